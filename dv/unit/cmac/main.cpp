#include <algorithm>
#include <deque>
#include <memory>
#include <random>
#include <utility>

#include "../aes/crypto_ref.h"
#include "Vbfs_cmac_tb.h"

using crypto_ref::Block;

namespace {

constexpr uint64_t seed_pairs = 0xc3ac0a1500000001ull;
constexpr uint64_t seed_shared_engine = 0xc3acba5e00000002ull;
constexpr uint64_t seed_reset_traffic = 0xc3ac5e7000000003ull;
constexpr int seed_initial_state = 0x1c3a;
constexpr uint64_t seed_device_secrets = 0xc3acd5ec00000004ull;
constexpr uint64_t seed_both_ports = 0xc3ac2b0700000005ull;
constexpr uint64_t seed_both_ports_reset = 0xc3ac2b5e00000006ull;

constexpr int pair_count = 300;
constexpr int shared_request_count = 400;
constexpr int reset_trial_count = 30;
constexpr uint64_t pair_limit = 150;
constexpr int seeded_secret_count = 4;
constexpr int both_port_request_count = 300;
constexpr int both_port_reset_count = 150;
// the unit's own bounds with client 1 competing, checked here as well as by its assertions
constexpr uint64_t auth_latency_limit = 103;
constexpr uint64_t puf_latency_limit = 145;

constexpr uint8_t msg_response = 0;
constexpr uint8_t msg_session = 1;
constexpr uint8_t msg_device_key = 2;
constexpr uint8_t msg_key_check = 3;
constexpr uint8_t key_test = 0;
constexpr uint8_t key_scan = 1;
constexpr uint8_t key_session = 2;

using Secret = std::array<uint8_t, 32>;

// K = CMAC(key, 0x01 || "BFS PUF DEVKEY1" || s), typed here from the specification
const char device_key_label[] = "BFS PUF DEVKEY1";

std::vector<uint8_t> device_key_message(const Secret& secret) {
    std::vector<uint8_t> message{0x01};
    message.insert(message.end(), device_key_label, device_key_label + 15);
    message.insert(message.end(), secret.begin(), secret.end());
    return message;
}

// s byte 0 is in bits 255:248 of the port
void secret_to_port(VlWide<8>& port, const Secret& secret) {
    for (int word = 0; word < 8; word++) port[word] = 0;
    for (int i = 0; i < 32; i++) port[7 - i / 4] |= uint32_t(secret[i]) << (24 - 8 * (i % 4));
}

Secret random_secret(std::mt19937_64& random) {
    Secret secret;
    for (auto& byte : secret) byte = uint8_t(random());
    return secret;
}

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

struct PufExpected {
    uint8_t msg;
    Block tag;
    uint64_t accepted;
    std::string name;
};

enum class Port { auth, puf };

struct Event {
    uint64_t cycle;
    Port port;
    bool response;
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
        top_->puf_req_valid_i = 0;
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

    // the secret and the puf key are held from the request until its response
    void set_puf(const Secret& secret, const Block& key, const std::string& name) {
        secret_ = secret;
        puf_key_ = key;
        puf_name_ = name;
        secret_to_port(top_->secret_i, secret);
        crypto_ref::to_port(top_->puf_key_i, key);
    }

    void present_puf(uint8_t msg) {
        top_->puf_req_valid_i = 1;
        top_->puf_req_msg_i = msg;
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
        puf_expected_.clear();
        stream_expected_.clear();
        after_response_ = false;
    }

    bool idle() const { return expected_.empty() && puf_expected_.empty() && stream_expected_.empty(); }
    bool puf_idle() const { return puf_expected_.empty(); }

    // clocks until every accepted request has its result
    void drain(uint64_t limit) {
        top_->req_valid_i = 0;
        top_->puf_req_valid_i = 0;
        top_->stream_req_valid_i = 0;
        uint64_t end = cycle_ + limit;
        while (!idle() && cycle_ < end) clock();
        tally_.check(idle(), "results missing after %llu cycles", (unsigned long long)limit);
    }

    Vbfs_cmac_tb& top() { return *top_; }
    uint64_t cycle() const { return cycle_; }
    bool accepted() const { return accepted_; }
    bool stream_accepted() const { return stream_accepted_; }
    bool puf_accepted() const { return puf_accepted_; }
    bool responded() const { return responded_; }
    bool puf_responded() const { return puf_responded_; }
    uint64_t last_response_cycle() const { return last_response_cycle_; }
    uint64_t last_latency() const { return last_latency_; }
    uint64_t max_latency() const { return max_latency_; }
    uint64_t max_puf_latency(uint8_t msg) const { return max_puf_latency_[msg & 1]; }
    int assertion_errors() const { return context_.errorCount(); }
    std::vector<Event>& events() { return events_; }

    // counts of the checks made in every cycle
    uint64_t cleared_checks() const { return cleared_checks_; }
    uint64_t cleared_failures() const { return cleared_failures_; }
    uint64_t routing_failures() const { return routing_failures_; }
    uint64_t priority_failures() const { return priority_failures_; }

  private:
    void observe() {
        accepted_ = false;
        puf_accepted_ = false;
        stream_accepted_ = false;
        responded_ = false;
        puf_responded_ = false;

        if (!top_->rst_n) {
            tally_.check(!top_->req_ready_o && !top_->puf_req_ready_o && !top_->stream_req_ready_o &&
                             !top_->rsp_valid_o && !top_->puf_rsp_valid_o && !top_->stream_rsp_valid_o,
                         "ready or valid high in reset at cycle %llu", (unsigned long long)cycle_);
            return;
        }

        observe_clearing();
        observe_routing();

        if (top_->rsp_valid_o) {
            responded_ = true;
            last_response_cycle_ = cycle_;
            if (expected_.empty()) {
                tally_.fail("cmac tag without a request at cycle " + std::to_string(cycle_));
            } else {
                Expected item = expected_.front();
                expected_.pop_front();
                Block seen = crypto_ref::from_port(top_->rsp_tag_o);
                last_latency_ = cycle_ - item.accepted;
                max_latency_ = std::max(max_latency_, last_latency_);
                events_.push_back({cycle_, Port::auth, true});
                tally_.check(top_->rsp_msg_o == item.msg && seen == item.tag,
                             "request accepted at cycle %llu, message %u: expected %s, seen message %u tag %s",
                             (unsigned long long)item.accepted, item.msg, crypto_ref::to_hex(item.tag).c_str(),
                             top_->rsp_msg_o, crypto_ref::to_hex(seen).c_str());
            }
        }

        if (top_->puf_rsp_valid_o) {
            puf_responded_ = true;
            last_response_cycle_ = cycle_;
            if (puf_expected_.empty()) {
                tally_.fail("puf tag without a request at cycle " + std::to_string(cycle_));
            } else {
                PufExpected item = puf_expected_.front();
                puf_expected_.pop_front();
                Block seen = crypto_ref::from_port(top_->puf_rsp_tag_o);
                last_latency_ = cycle_ - item.accepted;
                uint64_t& worst = max_puf_latency_[item.msg & 1];
                worst = std::max(worst, last_latency_);
                events_.push_back({cycle_, Port::puf, true});
                tally_.check(top_->puf_rsp_msg_o == item.msg && seen == item.tag,
                             "puf %s, message %u, accepted at cycle %llu: expected %s, seen message %u tag %s",
                             item.name.c_str(), item.msg, (unsigned long long)item.accepted,
                             crypto_ref::to_hex(item.tag).c_str(), top_->puf_rsp_msg_o,
                             crypto_ref::to_hex(seen).c_str());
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
            events_.push_back({cycle_, Port::auth, false});
        }

        if (top_->puf_req_valid_i && top_->puf_req_ready_o) {
            puf_accepted_ = true;
            uint8_t msg = top_->puf_req_msg_i;
            Block tag = msg == msg_device_key ? crypto_ref::aes128_cmac(puf_key_, device_key_message(secret_))
                                              : crypto_ref::aes128_encrypt(puf_key_, Block{});
            puf_expected_.push_back({msg, tag, cycle_, puf_name_});
            events_.push_back({cycle_, Port::puf, false});
        }

        if (top_->stream_req_valid_i && top_->stream_req_ready_o) {
            stream_accepted_ = true;
            uint8_t select = top_->stream_key_select_i;
            const Block& key = select == key_test      ? test_key_
                               : select == key_scan    ? scan_key_
                               : select == key_session ? session_key_
                                                       : puf_key_;
            stream_expected_.push_back(
                {crypto_ref::aes128_encrypt(key, crypto_ref::from_port(top_->stream_block_i)), cycle_});
        }
    }

    // Chain and nonce registers hold nothing while no message runs, and nothing in the cycle
    // after a response unless that cycle took a new request.
    void observe_clearing() {
        bool zero = crypto_ref::from_port(top_->chain_o) == Block{} && crypto_ref::from_port(top_->nonce_o) == Block{};
        if (!top_->busy_o && !top_->tag_out_o) {
            cleared_checks_++;
            if (!zero) cleared_failures_++;
        }
        if (after_response_) {
            tally_.check(zero, "chain or nonce register not zero in the cycle after the response at cycle %llu",
                         (unsigned long long)(cycle_ - 1));
        }
        after_response_ = top_->tag_out_o && !(top_->req_valid_i && top_->req_ready_o) &&
                          !(top_->puf_req_valid_i && top_->puf_req_ready_o);
    }

    // a tag appears only on the port that asked, and the authenticator always goes first
    void observe_routing() {
        bool good = !(top_->rsp_valid_o && top_->puf_rsp_valid_o);
        if (!top_->rsp_valid_o) good = good && crypto_ref::from_port(top_->rsp_tag_o) == Block{};
        if (!top_->puf_rsp_valid_o) good = good && crypto_ref::from_port(top_->puf_rsp_tag_o) == Block{};
        if (!good) routing_failures_++;
        if (top_->req_valid_i && top_->puf_req_ready_o) priority_failures_++;
    }

    crypto_ref::Tally& tally_;
    VerilatedContext context_;
    std::unique_ptr<Vbfs_cmac_tb> top_;
    uint64_t cycle_ = 0;
    Block test_key_{};
    Block scan_key_{};
    Block session_key_{};
    Block puf_key_{};
    Secret secret_{};
    std::string puf_name_;
    std::deque<Expected> expected_;
    std::deque<PufExpected> puf_expected_;
    std::deque<StreamExpected> stream_expected_;
    bool accepted_ = false;
    bool stream_accepted_ = false;
    bool puf_accepted_ = false;
    bool responded_ = false;
    bool puf_responded_ = false;
    bool after_response_ = false;
    uint64_t last_response_cycle_ = 0;
    uint64_t last_latency_ = 0;
    uint64_t max_latency_ = 0;
    uint64_t max_puf_latency_[2] = {0, 0};
    std::vector<Event> events_;
    uint64_t cleared_checks_ = 0;
    uint64_t cleared_failures_ = 0;
    uint64_t routing_failures_ = 0;
    uint64_t priority_failures_ = 0;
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

struct NamedSecret {
    std::string name;
    Secret secret;
};

std::vector<NamedSecret> device_secrets() {
    std::vector<NamedSecret> secrets;
    Secret zero{};
    Secret ones;
    ones.fill(0xff);
    Secret counting;
    for (int i = 0; i < 32; i++) counting[i] = uint8_t(i);
    secrets.push_back({"all zero", zero});
    secrets.push_back({"all ones", ones});
    secrets.push_back({"counting", counting});
    std::mt19937_64 random(seed_device_secrets);
    for (int i = 0; i < seeded_secret_count; i++)
        secrets.push_back({"seeded " + std::to_string(i), random_secret(random)});
    return secrets;
}

// one request of the puf port on an idle unit; returns the cycles from its acceptance to its tag
uint64_t run_puf_alone(Bench& bench, crypto_ref::Tally& tally, uint8_t msg, const std::string& name) {
    bench.present_puf(msg);
    uint64_t limit = bench.cycle() + 10;
    do bench.clock();
    while (!bench.puf_accepted() && bench.cycle() < limit);
    tally.check(bench.puf_accepted(), "%s: puf request %u not accepted on an idle unit", name.c_str(), msg);
    bench.top().puf_req_valid_i = 0;
    limit = bench.cycle() + 2 * puf_latency_limit;
    while (!bench.puf_responded() && bench.cycle() < limit) bench.clock();
    tally.check(bench.puf_responded(), "%s: no tag for puf request %u", name.c_str(), msg);
    uint64_t latency = bench.last_latency();
    bench.clock();
    return latency;
}

// device key and key check of named secrets; the check runs under the K that OpenSSL gives
void check_device_keys(Bench& bench, crypto_ref::Tally& tally) {
    std::vector<uint64_t> device_key_latency;
    std::vector<uint64_t> key_check_latency;
    for (const NamedSecret& item : device_secrets()) {
        Block device_key = crypto_ref::aes128_cmac(Block{}, device_key_message(item.secret));
        bench.set_puf(item.secret, Block{}, item.name + " device key");
        device_key_latency.push_back(run_puf_alone(bench, tally, msg_device_key, item.name));
        bench.set_puf(item.secret, device_key, item.name + " key check");
        key_check_latency.push_back(run_puf_alone(bench, tally, msg_key_check, item.name));
        bench.set_puf(Secret{}, Block{}, "none");
    }
    auto [device_low, device_high] = std::minmax_element(device_key_latency.begin(), device_key_latency.end());
    auto [check_low, check_high] = std::minmax_element(key_check_latency.begin(), key_check_latency.end());
    tally.check(*device_low == *device_high && *check_low == *check_high,
                "latency on an idle engine varies with the data");
    std::printf("idle engine: device key tag %llu cycles and key check %llu cycles after the request\n",
                (unsigned long long)*device_high, (unsigned long long)*check_high);
}

// accepts and responses from the event log, from a given index on
std::vector<Event> events_since(Bench& bench, size_t first) {
    return std::vector<Event>(bench.events().begin() + long(first), bench.events().end());
}

bool same_order(const std::vector<Event>& seen, const std::vector<std::pair<Port, bool>>& order) {
    if (seen.size() != order.size()) return false;
    for (size_t i = 0; i < seen.size(); i++)
        if (seen[i].port != order[i].first || seen[i].response != order[i].second) return false;
    return true;
}

// clocks until the requests offered now are all accepted, then drops them
void clock_until_taken(Bench& bench, bool auth, bool puf, uint64_t limit) {
    uint64_t end = bench.cycle() + limit;
    while ((auth || puf) && bench.cycle() < end) {
        bench.clock();
        if (bench.accepted()) {
            auth = false;
            bench.top().req_valid_i = 0;
        }
        if (bench.puf_accepted()) {
            puf = false;
            bench.top().puf_req_valid_i = 0;
        }
    }
}

// both ports at once on an idle unit, a puf message with both waiting, an authenticator message
// with both waiting
void check_priority(Bench& bench, crypto_ref::Tally& tally) {
    std::mt19937_64 random(seed_both_ports);
    bench.set_keys(random_block(random), random_block(random), random_block(random));
    const uint64_t limit = 4 * puf_latency_limit;
    const auto auth_accept = std::make_pair(Port::auth, false);
    const auto auth_response = std::make_pair(Port::auth, true);
    const auto puf_accept = std::make_pair(Port::puf, false);
    const auto puf_response = std::make_pair(Port::puf, true);

    for (uint8_t msg : {msg_device_key, msg_key_check}) {
        std::string name = msg == msg_device_key ? "same cycle, device key" : "same cycle, key check";
        bench.set_puf(random_secret(random), random_block(random), name);
        size_t first = bench.events().size();
        bench.present(random_request(random, msg_response));
        bench.present_puf(msg);
        bench.clock();
        tally.check(bench.accepted() && !bench.puf_accepted(), "%s: the authenticator is not taken first",
                    name.c_str());
        bench.top().req_valid_i = 0;
        clock_until_taken(bench, false, true, limit);
        bench.drain(limit);
        std::vector<Event> seen = events_since(bench, first);
        tally.check(same_order(seen, {auth_accept, auth_response, puf_accept, puf_response}),
                    "%s: order of accepts and tags", name.c_str());
        tally.check(seen.size() == 4 && seen[2].cycle == seen[1].cycle,
                    "%s: the waiting puf request is not taken in the authenticator's tag cycle", name.c_str());
    }

    // the source offers its next request while its own message runs, the secret being one for both
    {
        std::string name = "during a device key";
        bench.set_puf(random_secret(random), Block{}, name);
        size_t first = bench.events().size();
        bench.present_puf(msg_device_key);
        clock_until_taken(bench, false, true, limit);
        for (int i = 0; i < 30; i++) bench.clock();
        bench.present(random_request(random, msg_session));
        bench.present_puf(msg_key_check);
        clock_until_taken(bench, true, true, 2 * limit);
        bench.drain(limit);
        std::vector<Event> seen = events_since(bench, first);
        tally.check(same_order(seen, {puf_accept, puf_response, auth_accept, auth_response,
                                     puf_accept, puf_response}),
                    "%s: order of accepts and tags", name.c_str());
    }
    {
        std::string name = "during a response";
        bench.set_puf(random_secret(random), random_block(random), name);
        size_t first = bench.events().size();
        bench.present(random_request(random, msg_response));
        clock_until_taken(bench, true, false, limit);
        for (int i = 0; i < 10; i++) bench.clock();
        bench.present_puf(msg_device_key);
        for (int i = 0; i < 10; i++) bench.clock();
        bench.present(random_request(random, msg_session));
        clock_until_taken(bench, true, true, 2 * limit);
        bench.drain(limit);
        std::vector<Event> seen = events_since(bench, first);
        tally.check(same_order(seen, {auth_accept, auth_response, auth_accept, auth_response,
                                     puf_accept, puf_response}),
                    "%s: order of accepts and tags", name.c_str());
    }
}

// Both ports and client 1 with random gaps. The puf source offers its next request only after
// the tag of the last one and changes its secret and key only then, as the controller does.
void check_both_ports(Bench& bench, crypto_ref::Tally& tally, uint64_t seed, int count, bool with_resets) {
    std::mt19937_64 random(seed);
    bench.set_keys(random_block(random), random_block(random), random_block(random));
    int issued = 0;
    int puf_issued = 0;
    bool cmac_waiting = false;
    bool puf_waiting = false;
    bool stream_waiting = false;
    int resets = 0;
    uint64_t limit = bench.cycle() + uint64_t(count) * 400 + 1000;

    auto step = [&]() {
        bench.clock();
        if (bench.accepted()) {
            cmac_waiting = false;
            bench.top().req_valid_i = 0;
            issued++;
        }
        if (bench.puf_accepted()) {
            puf_waiting = false;
            bench.top().puf_req_valid_i = 0;
            puf_issued++;
        }
        if (bench.stream_accepted()) {
            stream_waiting = false;
            bench.top().stream_req_valid_i = 0;
        }
    };

    while (issued + puf_issued < count && bench.cycle() < limit) {
        // the authenticator is served first, so a busier one would starve the puf port
        if (!cmac_waiting && random() % 128 == 0) {
            bench.present(random_request(random, uint8_t(random() % 2)));
            cmac_waiting = true;
        }
        if (!puf_waiting && bench.puf_idle() && random() % 8 == 0) {
            uint8_t msg = random() % 2 ? msg_device_key : msg_key_check;
            bench.set_puf(random_secret(random), random() % 2 ? Block{} : random_block(random),
                          "random " + std::to_string(puf_issued));
            bench.present_puf(msg);
            puf_waiting = true;
        }
        if (!stream_waiting && random() % 4 == 0) {
            bench.present_stream(random() % 4 == 0 ? uint8_t(random() % 4) : key_session, random_block(random));
            stream_waiting = true;
        }

        if (with_resets && random() % 400 == 0) {
            // requests offered before the reset stay offered into the first cycle after it
            bench.reset(1 + int(random() % 3));
            resets++;
            if (cmac_waiting || puf_waiting) {
                bool auth_offered = cmac_waiting;
                uint64_t release = bench.cycle();
                while ((auth_offered ? cmac_waiting : puf_waiting) && bench.cycle() < release + 2) step();
                tally.check(auth_offered ? !cmac_waiting : !puf_waiting,
                            "request offered at reset release not accepted within 2 cycles");
            }
            continue;
        }
        step();
    }
    uint64_t settle = bench.cycle() + 4 * puf_latency_limit;
    while ((cmac_waiting || puf_waiting || stream_waiting) && bench.cycle() < settle) step();
    tally.check(issued + puf_issued >= count && !cmac_waiting && !puf_waiting && !stream_waiting,
                "only %d of %d requests accepted", issued + puf_issued, count);
    tally.check(issued > count / 4 && puf_issued > count / 4, "%d authenticator and %d puf requests", issued,
                puf_issued);
    bench.drain(4 * puf_latency_limit);
    if (with_resets) std::printf("%d resets under traffic on both ports\n", resets);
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

        check_device_keys(bench, tally);
        check_priority(bench, tally);
        check_both_ports(bench, tally, seed_both_ports, both_port_request_count, false);
        std::printf("with client 1 competing: authenticator tag up to %llu cycles, device key up to %llu, "
                    "key check up to %llu\n",
                    (unsigned long long)bench.max_latency(), (unsigned long long)bench.max_puf_latency(msg_device_key),
                    (unsigned long long)bench.max_puf_latency(msg_key_check));
        tally.check(bench.max_latency() <= auth_latency_limit, "authenticator tag after %llu cycles",
                    (unsigned long long)bench.max_latency());
        tally.check(bench.max_puf_latency(msg_device_key) <= puf_latency_limit &&
                        bench.max_puf_latency(msg_key_check) <= puf_latency_limit,
                    "puf tag later than %llu cycles", (unsigned long long)puf_latency_limit);
        check_both_ports(bench, tally, seed_both_ports_reset, both_port_reset_count, true);

        tally.check(bench.cleared_checks() > 0 && bench.cleared_failures() == 0,
                    "chain or nonce register not zero in %llu of %llu idle cycles",
                    (unsigned long long)bench.cleared_failures(), (unsigned long long)bench.cleared_checks());
        tally.check(bench.routing_failures() == 0, "%llu cycles with a tag on a port that did not ask",
                    (unsigned long long)bench.routing_failures());
        tally.check(bench.priority_failures() == 0, "%llu cycles with the puf port ready over the authenticator",
                    (unsigned long long)bench.priority_failures());
        tally.check(bench.assertion_errors() == 0, "%d assertion failures", bench.assertion_errors());
    } catch (const std::exception& error) {
        tally.fail(error.what());
    }
    return tally.finish();
}
