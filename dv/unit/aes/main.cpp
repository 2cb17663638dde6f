#include <algorithm>
#include <deque>
#include <memory>
#include <optional>
#include <random>
#include <utility>

#include "Vbfs_aes.h"
#include "crypto_ref.h"

using crypto_ref::Block;

namespace {

constexpr uint64_t seed_back_to_back = 0xae5b2b0000000001ull;
constexpr uint64_t seed_random_gaps = 0xae5ea90000000002ull;
constexpr uint64_t seed_reset_traffic = 0xae5e5e7000000003ull;
constexpr int seed_initial_state = 0x1a5e;

constexpr int random_block_count = 2000;
constexpr uint64_t initiation_interval = 20;
constexpr uint64_t latency_limit = 22;
constexpr int max_gap = 40;

struct Job {
    Block key;
    Block plain;
};

struct InFlight {
    Block expected;
    uint64_t accepted;
};

class Bench {
  public:
    explicit Bench(crypto_ref::Tally& tally) : tally_(tally) {
        context_.fatalOnError(false);
        context_.randReset(2);
        context_.randSeed(seed_initial_state);
        top_.reset(new Vbfs_aes{&context_});
        // a falling reset edge, as the asynchronous reset sees at power-up
        top_->clk = 0;
        top_->rst_n = 1;
        top_->eval();
        top_->rst_n = 0;
        top_->in_valid_i = 0;
        top_->eval();
    }

    ~Bench() { top_->final(); }

    // expected value supplied by the caller overrides the reference model
    // returns the cycles from the start until the first block was accepted
    uint64_t run(const std::vector<Job>& jobs, bool back_to_back, std::mt19937_64& random,
             const std::vector<Block>* typed_expected = nullptr) {
        std::uniform_int_distribution<int> gap_draw(0, max_gap);
        size_t next = 0;
        bool presenting = false;
        int gap = 0;
        std::vector<uint64_t> accepts;
        uint64_t start = cycle_;
        uint64_t limit = cycle_ + jobs.size() * (initiation_interval + max_gap + 2) + 100;

        while ((next < jobs.size() || !in_flight_.empty()) && cycle_ < limit) {
            if (!presenting && next < jobs.size()) {
                if (gap > 0) {
                    gap--;
                } else {
                    crypto_ref::to_port(top_->key_i, jobs[next].key);
                    crypto_ref::to_port(top_->block_i, jobs[next].plain);
                    presenting = true;
                }
            }
            top_->in_valid_i = presenting;
            if (presenting && typed_expected) expected_override_ = (*typed_expected)[next];
            bool accepted = clock();
            if (accepted) {
                accepts.push_back(cycle_ - 1);
                next++;
                presenting = false;
                gap = back_to_back ? 0 : gap_draw(random);
            }
        }
        top_->in_valid_i = 0;
        expected_override_.reset();
        tally_.check(next == jobs.size() && in_flight_.empty(), "blocks left over at cycle %llu: %zu not accepted, %zu not returned",
                     (unsigned long long)cycle_, jobs.size() - next, in_flight_.size());

        for (size_t i = 1; i < accepts.size(); i++) {
            uint64_t interval = accepts[i] - accepts[i - 1];
            if (back_to_back)
                tally_.check(interval == initiation_interval, "interval %llu between blocks %zu and %zu, expected 20",
                             (unsigned long long)interval, i - 1, i);
            else
                tally_.check(interval >= initiation_interval, "interval %llu below 20", (unsigned long long)interval);
        }
        return accepts.empty() ? UINT64_MAX : accepts.front() - start;
    }

    void reset(int cycles) {
        top_->rst_n = 0;
        for (int i = 0; i < cycles; i++) clock();
        top_->rst_n = 1;
        in_flight_.clear();
    }

    void idle(int cycles) {
        top_->in_valid_i = 0;
        for (int i = 0; i < cycles; i++) clock();
    }

    Vbfs_aes& top() { return *top_; }
    uint64_t max_latency() const { return max_latency_; }
    uint64_t min_latency() const { return min_latency_; }
    size_t in_flight() const { return in_flight_.size(); }
    int assertion_errors() const { return context_.errorCount(); }

    // one clock cycle with the inputs already driven, returns whether a block was accepted
    bool clock() {
        top_->clk = 0;
        top_->eval();
        context_.timeInc(1);
        bool accepted = observe();
        top_->clk = 1;
        top_->eval();
        context_.timeInc(1);
        cycle_++;
        return accepted;
    }

  private:
    bool observe() {
        if (!top_->rst_n) {
            tally_.check(!top_->in_ready_o && !top_->out_valid_o, "ready or valid high in reset at cycle %llu",
                         (unsigned long long)cycle_);
            return false;
        }

        if (top_->out_valid_o) {
            if (in_flight_.empty()) {
                tally_.fail("result without an accepted block at cycle " + std::to_string(cycle_));
            } else {
                InFlight item = in_flight_.front();
                in_flight_.pop_front();
                Block seen = crypto_ref::from_port(top_->out_block_o);
                uint64_t latency = cycle_ - item.accepted;
                max_latency_ = std::max(max_latency_, latency);
                min_latency_ = std::min(min_latency_, latency);
                tally_.check(seen == item.expected, "block accepted at cycle %llu: expected %s, seen %s",
                             (unsigned long long)item.accepted, crypto_ref::to_hex(item.expected).c_str(),
                             crypto_ref::to_hex(seen).c_str());
                tally_.check(latency <= latency_limit, "latency %llu above 22", (unsigned long long)latency);
            }
        }

        bool accepted = top_->in_valid_i && top_->in_ready_o;
        if (accepted) {
            Block key = crypto_ref::from_port(top_->key_i);
            Block plain = crypto_ref::from_port(top_->block_i);
            Block expected = expected_override_ ? *expected_override_ : crypto_ref::aes128_encrypt(key, plain);
            in_flight_.push_back({expected, cycle_});
        }
        return accepted;
    }

    crypto_ref::Tally& tally_;
    VerilatedContext context_;
    std::unique_ptr<Vbfs_aes> top_;
    uint64_t cycle_ = 0;
    std::deque<InFlight> in_flight_;
    std::optional<Block> expected_override_;
    uint64_t max_latency_ = 0;
    uint64_t min_latency_ = UINT64_MAX;
};

Block random_block(std::mt19937_64& random) {
    Block block;
    for (auto& byte : block) byte = uint8_t(random());
    return block;
}

std::vector<Job> random_jobs(std::mt19937_64& random, int count) {
    std::vector<Job> jobs;
    for (int i = 0; i < count; i++) jobs.push_back({random_block(random), random_block(random)});
    return jobs;
}

}  // namespace

int main(int argc, char** argv) {
    crypto_ref::Tally tally;
    try {
        Bench bench(tally);
        std::mt19937_64 random(seed_back_to_back);

        // reset, ready must stay low
        bench.top().in_valid_i = 1;
        bench.reset(5);
        bench.idle(2);

        // FIPS-197 Appendix B and Appendix C.1
        const std::vector<Job> fips_jobs = {
            {crypto_ref::from_hex("2b7e151628aed2a6abf7158809cf4f3c"),
             crypto_ref::from_hex("3243f6a8885a308d313198a2e0370734")},
            {crypto_ref::from_hex("000102030405060708090a0b0c0d0e0f"),
             crypto_ref::from_hex("00112233445566778899aabbccddeeff")},
        };
        const std::vector<Block> fips_expected = {
            crypto_ref::from_hex("3925841d02dc09fbdc118597196a0b32"),
            crypto_ref::from_hex("69c4e0d86a7b0430d8cdb78070b4c55a"),
        };
        for (size_t i = 0; i < fips_jobs.size(); i++)
            tally.check(crypto_ref::aes128_encrypt(fips_jobs[i].key, fips_jobs[i].plain) == fips_expected[i],
                        "reference model disagrees with FIPS-197 vector %zu", i);
        bench.run(fips_jobs, true, random, &fips_expected);
        bench.idle(5);

        // random blocks back to back
        bench.run(random_jobs(random, random_block_count), true, random);
        std::printf("back to back: latency %llu to %llu cycles\n", (unsigned long long)bench.min_latency(),
                    (unsigned long long)bench.max_latency());
        bench.idle(5);

        // random blocks with random gaps
        std::mt19937_64 gap_random(seed_random_gaps);
        bench.run(random_jobs(gap_random, random_block_count), false, gap_random);
        bench.idle(5);

        // reset in mid-block, then a block offered in the first cycle after release
        std::mt19937_64 reset_random(seed_reset_traffic);
        for (int trial = 0; trial < 20; trial++) {
            bench.run(random_jobs(reset_random, 1), true, reset_random);
            std::vector<Job> lost = random_jobs(reset_random, 1);
            crypto_ref::to_port(bench.top().key_i, lost[0].key);
            crypto_ref::to_port(bench.top().block_i, lost[0].plain);
            bench.top().in_valid_i = 1;
            bench.clock();
            tally.check(bench.in_flight() == 1, "block not accepted before the reset");
            bench.idle(1 + reset_random() % 19);
            bench.top().in_valid_i = 1;
            bench.reset(1 + reset_random() % 4);
            uint64_t wait = bench.run(random_jobs(reset_random, 2), true, reset_random);
            tally.check(wait <= 1, "first block after reset accepted after %llu cycles", (unsigned long long)wait);
            bench.idle(25);
        }
        std::printf("latency %llu to %llu cycles over all blocks\n", (unsigned long long)bench.min_latency(),
                    (unsigned long long)bench.max_latency());
        tally.check(bench.assertion_errors() == 0, "%d assertion failures", bench.assertion_errors());
    } catch (const std::exception& error) {
        tally.fail(error.what());
    }
    return tally.finish();
}
