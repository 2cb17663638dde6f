#pragma once

#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/params.h>

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <stdexcept>
#include <string>
#include <vector>

#include "verilated.h"

namespace crypto_ref {

using Block = std::array<uint8_t, 16>;

inline Block from_hex(const char* text) {
    Block block{};
    if (std::strlen(text) != 32) throw std::runtime_error(std::string("bad hex block ") + text);
    for (int i = 0; i < 16; i++) {
        unsigned value = 0;
        if (std::sscanf(text + 2 * i, "%2x", &value) != 1)
            throw std::runtime_error(std::string("bad hex block ") + text);
        block[i] = static_cast<uint8_t>(value);
    }
    return block;
}

inline std::string to_hex(const uint8_t* data, size_t length) {
    std::string text;
    char digits[3];
    for (size_t i = 0; i < length; i++) {
        std::snprintf(digits, sizeof digits, "%02x", data[i]);
        text += digits;
    }
    return text;
}

inline std::string to_hex(const Block& block) { return to_hex(block.data(), block.size()); }

// byte 0 is the most significant byte of the port (bits 127:120)
inline void to_port(VlWide<4>& port, const Block& block) {
    for (int word = 0; word < 4; word++) port[word] = 0;
    for (int i = 0; i < 16; i++) port[3 - i / 4] |= uint32_t(block[i]) << (24 - 8 * (i % 4));
}

inline Block from_port(const VlWide<4>& port) {
    Block block{};
    for (int i = 0; i < 16; i++) block[i] = uint8_t(port[3 - i / 4] >> (24 - 8 * (i % 4)));
    return block;
}

inline Block aes128_encrypt(const Block& key, const Block& plain) {
    Block cipher{};
    EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
    int length = 0;
    bool good = context && EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), nullptr, key.data(), nullptr) == 1 &&
                EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
                EVP_EncryptUpdate(context, cipher.data(), &length, plain.data(), 16) == 1 && length == 16;
    EVP_CIPHER_CTX_free(context);
    if (!good) throw std::runtime_error("openssl aes-128-ecb failed");
    return cipher;
}

inline Block aes128_cmac(const Block& key, const std::vector<uint8_t>& message) {
    Block tag{};
    EVP_MAC* mac = EVP_MAC_fetch(nullptr, "CMAC", nullptr);
    EVP_MAC_CTX* context = mac ? EVP_MAC_CTX_new(mac) : nullptr;
    char cipher_name[] = "AES-128-CBC";
    OSSL_PARAM params[] = {OSSL_PARAM_construct_utf8_string(OSSL_MAC_PARAM_CIPHER, cipher_name, 0),
                           OSSL_PARAM_construct_end()};
    size_t length = 0;
    bool good = context && EVP_MAC_init(context, key.data(), key.size(), params) == 1 &&
                EVP_MAC_update(context, message.data(), message.size()) == 1 &&
                EVP_MAC_final(context, tag.data(), &length, tag.size()) == 1 && length == 16;
    EVP_MAC_CTX_free(context);
    EVP_MAC_free(mac);
    if (!good) throw std::runtime_error("openssl cmac failed");
    return tag;
}

// doubling in GF(2^128) as used for the RFC 4493 subkeys
inline Block gf_double(const Block& value) {
    Block result{};
    for (int i = 0; i < 16; i++) result[i] = uint8_t((value[i] << 1) | (i < 15 ? value[i + 1] >> 7 : 0));
    if (value[0] & 0x80) result[15] ^= 0x87;
    return result;
}

class Tally {
  public:
    void check(bool condition, const char* format, ...) {
        if (condition) {
            passed_++;
            return;
        }
        failed_++;
        std::va_list args;
        va_start(args, format);
        std::printf("FAIL: ");
        std::vprintf(format, args);
        std::printf("\n");
        va_end(args);
    }
    void fail(const std::string& message) {
        failed_++;
        std::printf("FAIL: %s\n", message.c_str());
    }
    int finish() const {
        std::printf("%d passed, %d failed\n", passed_, failed_);
        return failed_ == 0 && passed_ > 0 ? 0 : 1;
    }

  private:
    int passed_ = 0;
    int failed_ = 0;
};

}  // namespace crypto_ref
