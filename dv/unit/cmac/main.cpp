#include <algorithm>
#include <deque>
#include <memory>
#include <random>

#include "../aes/crypto_ref.h"
#include "Vbfs_cmac_tb.h"

using crypto_ref::Block;

namespace {

constexpr uint64_t seed_pairs = 0xc3ac0a1500000001ull;
constexpr uint64_t seed_shared_engine = 0xc3acba5e00000002ull;
constexpr uint64_t seed_reset_traffic = 0xc3ac5e7000000003ull;
constexpr int seed_initial_state = 0x1c3a;

constexpr int pair_count = 300;
constexpr int shared_request_count = 400;
constexpr int reset_trial_count = 30;
constexpr uint64_t pair_limit = 150;

constexpr uint8_t msg_response = 0;
constexpr uint8_t msg_session = 1;
constexpr uint8_t key_test = 0;
constexpr uint8_t key_scan = 1;
constexpr uint8_t key_session = 2;

struct Request {
    uint8_t msg;
    Block nonce;
    uint64_t device_id;
    uint8_t level;
};

struct Expected {
    uint8_t msg;
    Block tag;
    uint64_t accepted;
};

struct StreamExpected {
    Block block;
    uint64_t accepted;
};

std::vector<uint8_t> message_bytes(const Request& request) {
    std::vector<uint8_t> message(request.nonce.begin(), request.nonce.end());
    if (request.msg == msg_response)
        for (int i = 7; i >= 0; i--) message.push_back(uint8_t(request.device_id >> (8 * i)));
    message.push_back(request.level);
    return message;
}

Block random_block(std::mt19937_64& random) {
    Block block;
    for (auto& byte : block) byte = uint8_t(random());
    return block;
}

Request random_request(std::mt19937_64& random, uint8_t msg) {
    return {msg, random_block(random), random(), uint8_t(random() % 8)};
}

class Bench {
  public:
    explicit Bench(crypto_ref::Tally& tally) : tally_(tally) {
        context_.fatalOnError(false);
        context_.randReset(2);
        context_.randSeed(seed_initial_state);
        top_.reset(new Vbfs_cmac_tb{&context_});
        // a falling reset edge, as the asynchronous reset sees at power-up
        top_->clk = 0;
        top_->rst_n = 1;
        top_->eval();
        top_->rst_n = 0;
        top_->req_valid_i = 0;
        top_->stream_req_valid_i = 0;
        top_->eval();
    }

    ~Bench() { top_->final(); }

    void set_keys(const Block& test_key, const Block& scan_key, const Block& session_key) {
        test_key_ = test_key;
        scan_key_ = scan_key;
        session_key_ = session_key;
        crypto_ref::to_port(top_->test_key_i, test_key);
        crypto_ref::to_port(top_->scan_key_i, scan_key);
        crypto_ref::to_port(top_->session_key_i, session_key);
    }

    void present(const Request& request) {
        top_->req_valid_i = 1;
        top_->req_msg_i = request.msg;
        crypto_ref::to_port(top_->req_nonce_i, request.nonce);
        top_->req_device_id_i = request.device_id;
        top_->req_level_i = request.level;
    }

    void present_stream(uint8_t key_select, const Block& block) {
        top_->stream_req_valid_i = 1;
        top_->stream_key_select_i = key_select;
        crypto_ref::to_port(top_->stream_block_i, block);
    }

    // one clock cycle with the inputs already driven
    void clock() {
        top_->clk = 0;
        top_->eval();
        context_.timeInc(1);
        observe();
        top_->clk = 1;
        top_->eval();
        context_.timeInc(1);
        cycle_++;
    }

    void reset(int cycles) {
        top_->rst_n = 0;
        for (int i = 0; i < cycles; i++) clock();
        top_->rst_n = 1;
        expected_.clear();
        stream_expected_.clear();
    }

    bool idle() const { return expected_.empty() && stream_expected_.empty(); }

    // clocks until every accepted request has its result
    void drain(uint64_t limit) {
        top_->req_valid_i = 0;
        top_->stream_req_valid_i = 0;
        uint64_t end = cycle_ + limit;
        while (!idle() && cycle_ < end) clock();
        tally_.check(idle(), "results missing after %llu cycles", (unsigned long long)limit);
    }

    Vbfs_cmac_tb& top() { return *top_; }
    uint64_t cycle() const { return cycle_; }
    bool accepted() const { return accepted_; }
    bool stream_accepted() const { return stream_accepted_; }
    bool responded() const { return responded_; }
    uint64_t last_response_cycle() const { return last_response_cycle_; }
    uint64_t max_latency() const { return max_latency_; }
    int assertion_errors() const { return context_.errorCount(); }

  private:
    void observe() {
        accepted_ = false;
        stream_accepted_ = false;
        responded_ = false;

        if (!top_->rst_n) {
            tally_.check(!top_->req_ready_o && !top_->stream_req_ready_o && !top_->rsp_valid_o &&
                             !top_->stream_rsp_valid_o,
                         "ready or valid high in reset at cycle %llu", (unsigned long long)cycle_);
            return;
        }

        if (top_->rsp_valid_o) {
            responded_ = true;
            last_response_cycle_ = cycle_;
            if (expected_.empty()) {
                tally_.fail("cmac tag without a request at cycle " + std::to_string(cycle_));
            } else {
                Expected item = expected_.front();
                expected_.pop_front();
                Block seen = crypto_ref::from_port(top_->rsp_tag_o);
                max_latency_ = std::max(max_latency_, cycle_ - item.accepted);
                tally_.check(top_->rsp_msg_o == item.msg && seen == item.tag,
                             "request accepted at cycle %llu, message %u: expected %s, seen message %u tag %s",
                             (unsigned long long)item.accepted, item.msg, crypto_ref::to_hex(item.tag).c_str(),
                             top_->rsp_msg_o, crypto_ref::to_hex(seen).c_str());
            }
        }

        if (top_->stream_rsp_valid_o) {
            if (stream_expected_.empty()) {
                tally_.fail("stream result without a request at cycle " + std::to_string(cycle_));
            } else {
                StreamExpected item = stream_expected_.front();
                stream_expected_.pop_front();
                Block seen = crypto_ref::from_port(top_->stream_rsp_block_o);
                tally_.check(seen == item.block, "stream block accepted at cycle %llu: expected %s, seen %s",
                             (unsigned long long)item.accepted, crypto_ref::to_hex(item.block).c_str(),
                             crypto_ref::to_hex(seen).c_str());
            }
        }

        if (top_->req_valid_i && top_->req_ready_o) {
            accepted_ = true;
            Request request{top_->req_msg_i, crypto_ref::from_port(top_->req_nonce_i), top_->req_device_id_i,
                            top_->req_level_i};
            const Block& key = request.msg == msg_response ? test_key_ : scan_key_;
            expected_.push_back({request.msg, crypto_ref::aes128_cmac(key, message_bytes(request)), cycle_});
        }

        if (top_->stream_req_valid_i && top_->stream_req_ready_o) {
            stream_accepted_ = true;
            uint8_t select = top_->stream_key_select_i;
            const Block& key = select == key_test ? test_key_ : select == key_scan ? scan_key_ : session_key_;
            stream_expected_.push_back(
                {crypto_ref::aes128_encrypt(key, crypto_ref::from_port(top_->stream_block_i)), cycle_});
        }
    }

    crypto_ref::Tally& tally_;
    VerilatedContext context_;
    std::unique_ptr<Vbfs_cmac_tb> top_;
    uint64_t cycle_ = 0;
    Block test_key_{};
    Block scan_key_{};
    Block session_key_{};
    std::deque<Expected> expected_;
    std::deque<StreamExpected> stream_expected_;
    bool accepted_ = false;
    bool stream_accepted_ = false;
    bool responded_ = false;
    uint64_t last_response_cycle_ = 0;
    uint64_t max_latency_ = 0;
};

// RFC 4493 section 4, checked against the reference model
void check_reference(crypto_ref::Tally& tally) {
    const Block key = crypto_ref::from_hex("2b7e151628aed2a6abf7158809cf4f3c");
    const Block subkey_l = crypto_ref::from_hex("7df76b0c1ab899b33e42f047b91b546f");
    const Block subkey_k1 = crypto_ref::from_hex("fbeed618357133667c85e08f7236a8de");
    const Block subkey_k2 = crypto_ref::from_hex("f7ddac306ae266ccf90bc11ee46d513b");
    const char* message_hex[] = {"6bc1bee22e409f96e93d7e117393172a", "ae2d8a571e03ac9c9eb76fac45af8e51",
                                 "30c81c46a35ce411e5fbc1191a0a52ef", "f69f2445df4f9b17ad2b417be66c3710"};
    std::vector<uint8_t> message;
    for (const char* hex : message_hex) {
        Block block = crypto_ref::from_hex(hex);
        message.insert(message.end(), block.begin(), block.end());
    }
    const struct {
        size_t length;
        const char* tag;
    } examples[] = {{0, "bb1d6929e95937287fa37d129b756746"},
                    {16, "070a16b46b4d4144f79bdd9dd04a287c"},
                    {40, "dfa66747de9ae63030ca32611497c827"},
                    {64, "51f0bebf7e3b9d92fc49741779363cfe"}};

    Block zero{};
    Block l = crypto_ref::aes128_encrypt(key, zero);
    tally.check(l == subkey_l, "reference AES(K, 0) differs from RFC 4493");
    tally.check(crypto_ref::gf_double(l) == subkey_k1, "reference K1 differs from RFC 4493");
    tally.check(crypto_ref::gf_double(crypto_ref::gf_double(l)) == subkey_k2, "reference K2 differs from RFC 4493");
    for (const auto& example : examples) {
        std::vector<uint8_t> prefix(message.begin(), message.begin() + example.length);
        tally.check(crypto_ref::aes128_cmac(key, prefix) == crypto_ref::from_hex(example.tag),
                    "reference CMAC differs from RFC 4493 for length %zu", example.length);
    }
}

// the RFC key through the design: L at the engine port, K2 folded into the chain
void check_rfc_subkeys(Bench& bench, crypto_ref::Tally& tally) {
    const Block key = crypto_ref::from_hex("2b7e151628aed2a6abf7158809cf4f3c");
    const Block subkey_l = crypto_ref::from_hex("7df76b0c1ab899b33e42f047b91b546f");
    const Block subkey_k2 = crypto_ref::from_hex("f7ddac306ae266ccf90bc11ee46d513b");
    const Request requests[] = {
        {msg_response, crypto_ref::from_hex("6bc1bee22e409f96e93d7e117393172a"), 0xae2d8a571e03ac9cull, 3},
        {msg_session, crypto_ref::from_hex("6bc1bee22e409f96e93d7e117393172a"), 0, 3},
    };
    bench.set_keys(key, key, Block{});
    for (const Request& request : requests) {
        // padded second block as placed in the chain at accept
        Block padded{};
        std::vector<uint8_t> message = message_bytes(request);
        size_t tail = message.size() - 16;
        std::copy(message.begin() + 16, message.end(), padded.begin());
        padded[tail] = 0x80;

        bench.present(request);
        uint64_t accept_limit = bench.cycle() + 10;
        do bench.clock();
        while (!bench.accepted() && bench.cycle() < accept_limit);
        bench.top().req_valid_i = 0;
        uint64_t limit = bench.cycle() + 100;
        while (!bench.top().cmac_result_valid_o && bench.cycle() < limit) bench.clock();
        tally.check(crypto_ref::from_port(bench.top().cmac_result_block_o) == subkey_l,
                    "first engine result for the RFC 4493 key is not L");
        bench.clock();
        bench.top().eval();
        Block chain = crypto_ref::from_port(bench.top().chain_o);
        Block k2{};
        for (int i = 0; i < 16; i++) k2[i] = chain[i] ^ padded[i];
        tally.check(k2 == subkey_k2, "subkey K2 for the RFC 4493 key: expected %s, seen %s",
                    crypto_ref::to_hex(subkey_k2).c_str(), crypto_ref::to_hex(k2).c_str());
        bench.drain(200);
    }
}

// the two requests after a nonce, back to back, with random keys
void check_pairs(Bench& bench, crypto_ref::Tally& tally) {
    std::mt19937_64 random(seed_pairs);
    uint64_t worst = 0;
    for (int pair = 0; pair < pair_count; pair++) {
        bench.set_keys(random_block(random), random_block(random), random_block(random));
        Request first = random_request(random, msg_response);
        Request second = first;
        second.msg = msg_session;
        second.device_id = random();

        bench.present(first);
        uint64_t start = bench.cycle();
        int phase = 0;
        int responses = 0;
        uint64_t limit = start + 400;
        while (responses < 2 && bench.cycle() < limit) {
            bench.clock();
            if (bench.responded()) responses++;
            if (bench.accepted()) {
                if (phase == 0)
                    bench.present(second);
                else
                    bench.top().req_valid_i = 0;
                phase++;
            }
        }
        uint64_t elapsed = bench.last_response_cycle() - start;
        worst = std::max(worst, elapsed);
        tally.check(responses == 2 && elapsed <= pair_limit, "pair %d: %d tags, second after %llu cycles", pair,
                    responses, (unsigned long long)elapsed);
        bench.drain(10);
        for (int i = 0; i < int(random() % 4); i++) bench.clock();
    }
    std::printf("request pair: both tags within %llu cycles of the first request\n", (unsigned long long)worst);
}

// requests with random gaps while client 1 competes for the engine
void check_shared_engine(Bench& bench, crypto_ref::Tally& tally, uint64_t seed, int count, bool with_resets) {
    std::mt19937_64 random(seed);
    bench.set_keys(random_block(random), random_block(random), random_block(random));
    int issued = 0;
    bool cmac_waiting = false;
    bool stream_waiting = false;
    int resets = 0;
    uint64_t limit = bench.cycle() + uint64_t(count) * 200 + 1000;

    auto step = [&]() {
        bench.clock();
        if (bench.accepted()) {
            cmac_waiting = false;
            bench.top().req_valid_i = 0;
            issued++;
        }
        if (bench.stream_accepted()) {
            stream_waiting = false;
            bench.top().stream_req_valid_i = 0;
        }
    };

    while (issued < count && bench.cycle() < limit) {
        if (!cmac_waiting && random() % 8 == 0) {
            bench.present(random_request(random, uint8_t(random() % 2)));
            cmac_waiting = true;
        }
        if (!stream_waiting && random() % 4 == 0) {
            bench.present_stream(random() % 4 == 0 ? uint8_t(random() % 3) : key_session, random_block(random));
            stream_waiting = true;
        }

        if (with_resets && random() % 300 == 0) {
            // requests offered before the reset stay offered into the first cycle after it
            bench.reset(1 + int(random() % 3));
            resets++;
            if (cmac_waiting) {
                uint64_t release = bench.cycle();
                while (cmac_waiting && bench.cycle() < release + 2) step();
                tally.check(!cmac_waiting, "request offered at reset release not accepted within 2 cycles");
            }
            continue;
        }
        step();
    }
    uint64_t settle = bench.cycle() + 200;
    while ((cmac_waiting || stream_waiting) && bench.cycle() < settle) step();
    tally.check(issued == count && !stream_waiting, "only %d of %d requests accepted", issued, count);
    bench.drain(400);
    if (with_resets) std::printf("%d resets under traffic\n", resets);
}

}  // namespace

int main() {
    crypto_ref::Tally tally;
    try {
        check_reference(tally);

        Bench bench(tally);
        bench.top().req_valid_i = 1;
        bench.top().stream_req_valid_i = 1;
        bench.reset(5);
        bench.top().req_valid_i = 0;
        bench.top().stream_req_valid_i = 0;
        for (int i = 0; i < 3; i++) bench.clock();

        check_rfc_subkeys(bench, tally);
        check_pairs(bench, tally);
        check_shared_engine(bench, tally, seed_shared_engine, shared_request_count, false);
        std::printf("tag latency up to %llu cycles\n", (unsigned long long)bench.max_latency());
        check_shared_engine(bench, tally, seed_reset_traffic, reset_trial_count * 10, true);
        tally.check(bench.assertion_errors() == 0, "%d assertion failures", bench.assertion_errors());
    } catch (const std::exception& error) {
        tally.fail(error.what());
    }
    return tally.finish();
}
