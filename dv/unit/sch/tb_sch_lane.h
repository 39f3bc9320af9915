#pragma once

#include <cstdint>

namespace tb_sch {

int test_retune_run(uint64_t seed, int argc, char** argv);
int test_retune_reclass(uint64_t seed, int argc, char** argv);
int test_retune_decide(uint64_t seed, int argc, char** argv);
int test_retune_acquire(uint64_t seed, int argc, char** argv);
int test_cancel_grant(uint64_t seed, int argc, char** argv);
int test_overflow_read_boundary(uint64_t seed, int argc, char** argv);
int test_overflow_retune(uint64_t seed, int argc, char** argv);
int test_ana_restart_cycle(uint64_t seed, int argc, char** argv);
int test_reclass_max_lead(uint64_t seed, int argc, char** argv);

}  // namespace tb_sch
