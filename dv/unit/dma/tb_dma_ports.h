#pragma once

#include <verilated.h>

#include <cstdint>

// bit fields of scalar and wide verilator ports
template <typename T>
inline void field_set(T& port, int lsb, int width, uint64_t value) {
    const uint64_t mask = (width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1)) << lsb;
    port = T((uint64_t(port) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
inline void field_set(VlWide<N>& port, int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        uint32_t& word = port[index / 32];
        word = (word & ~(1u << (index % 32))) | (uint32_t((value >> bit) & 1u) << (index % 32));
    }
}

template <typename T>
inline uint64_t field_get(const T& port, int lsb, int width) {
    const uint64_t value = uint64_t(port) >> lsb;
    return width >= 64 ? value : value & ((uint64_t(1) << width) - 1);
}

template <std::size_t N>
inline uint64_t field_get(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        value |= uint64_t((port[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
}

template <typename T>
inline void bytes_set(T& port, int lsb, const uint8_t* bytes, int count) {
    for (int byte = 0; byte < count; ++byte) field_set(port, lsb + 8 * byte, 8, bytes[byte]);
}

template <typename T>
inline void bytes_get(const T& port, int lsb, uint8_t* bytes, int count) {
    for (int byte = 0; byte < count; ++byte) bytes[byte] = uint8_t(field_get(port, lsb + 8 * byte, 8));
}

// llr beat token
constexpr int kLbBeatLsb = 128;
constexpr int kLbKindLsb = 130;
constexpr int kLbEpochLsb = 131;
constexpr int kLbLaneLsb = 135;

// record token in the data field
constexpr int kRtBurstLsb = 0;
constexpr int kRtFirstLsb = 16;
constexpr int kRtCountLsb = 48;
constexpr int kRtSnrLsb = 80;
constexpr int kRtClsLsb = 96;
constexpr int kRtPadLsb = 100;
constexpr int kRtFlagLsb = 106;

// record fields from tkd_sch
constexpr int kDrTimeLsb = 0;
constexpr int kDrFirstSeqLsb = 64;
constexpr int kDrSamplesLsb = 96;
constexpr int kDrRateLsb = 128;
constexpr int kDrOffsetLsb = 160;
constexpr int kDrBurstLsb = 192;
constexpr int kDrClsLsb = 208;
constexpr int kDrDcodeLsb = 212;
constexpr int kDrLaneLsb = 215;
constexpr int kDrEpochLsb = 218;
constexpr int kDrToken = 222;
constexpr int kDrAcq = 223;
constexpr int kDrReject = 224;
constexpr int kDrError = 225;
