#pragma once

#include <cstdint>

namespace tb_sch {

int test_rate_confirm(uint64_t seed, int argc, char** argv);
int test_rate_mismatch(uint64_t seed, int argc, char** argv);
int test_rate_certain(uint64_t seed, int argc, char** argv);
int test_confirm_level(uint64_t seed, int argc, char** argv);
int test_floor_late(uint64_t seed, int argc, char** argv);
int test_floor_psd_off(uint64_t seed, int argc, char** argv);
int test_confirm_threshold(uint64_t seed, int argc, char** argv);
int test_confirm_latch(uint64_t seed, int argc, char** argv);
int test_auto_gain(uint64_t seed, int argc, char** argv);
int test_merged_carriers(uint64_t seed, int argc, char** argv);

}  // namespace tb_sch
