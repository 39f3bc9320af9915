#pragma once

#include <cstdint>

struct RecipExpect {
    long cycle = 0;
    uint32_t port = 0;
    uint32_t tag = 0;
    bool zero = false;
    uint32_t mant = 0;
    uint32_t exp = 0;
};

// mant * 2^-exp <= 1/x < (mant + 1) * 2^-exp with mant in [2^15, 2^16)
inline RecipExpect reciprocal(uint32_t x) {
    const int mant_w = 16;
    RecipExpect expect;
    if (x == 0) {
        expect.zero = true;
        return expect;
    }
    for (uint32_t exp = 0; exp < 64; ++exp) {
        uint64_t mant = (uint64_t(1) << exp) / x;
        if (mant >= (1u << (mant_w - 1))) {
            expect.mant = uint32_t(mant);
            expect.exp = exp;
            break;
        }
    }
    return expect;
}
