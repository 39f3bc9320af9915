#pragma once

#include <cstdint>

namespace tb_sch {

int test_retune_anchor(uint64_t seed, int argc, char** argv);
int test_error_capture(uint64_t seed, int argc, char** argv);
int test_error_admit(uint64_t seed, int argc, char** argv);
int test_error_backoff(uint64_t seed, int argc, char** argv);
int test_refuse_again(uint64_t seed, int argc, char** argv);
int test_commit_capture_done(uint64_t seed, int argc, char** argv);
int test_error_before_capture(uint64_t seed, int argc, char** argv);
int test_error_analyse(uint64_t seed, int argc, char** argv);
int test_error_refused(uint64_t seed, int argc, char** argv);
int test_error_fail_end(uint64_t seed, int argc, char** argv);
int test_retune_anchor_error(uint64_t seed, int argc, char** argv);
int test_drain_restart(uint64_t seed, int argc, char** argv);

}  // namespace tb_sch
