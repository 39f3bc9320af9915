#pragma once

#include <cstdint>

namespace tb_sch {

int test_retune_axi_error(uint64_t seed, int argc, char** argv);
int test_expire_token(uint64_t seed, int argc, char** argv);
int test_expire_two_owed(uint64_t seed, int argc, char** argv);

}  // namespace tb_sch
