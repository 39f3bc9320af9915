#pragma once

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include <unistd.h>

// scenario files sit in cases/ beside the bench binary, so that no build folder is compiled in and
// a compiler cache serves every copy of a bench
inline std::string tb_case_dir() {
    char path[4096];
    const ssize_t length = readlink("/proc/self/exe", path, sizeof(path) - 1);
    if (length <= 0) return "cases";
    const std::string binary(path, static_cast<size_t>(length));
    return binary.substr(0, binary.rfind('/')) + "/cases";
}

// seed from +verilator+seed+N so that the rtl and the stimulus follow one number
inline uint64_t tb_seed(int argc, char** argv) {
    const char* key = "+verilator+seed+";
    for (int i = 1; i < argc; ++i) {
        if (std::strncmp(argv[i], key, std::strlen(key)) == 0) {
            return std::strtoull(argv[i] + std::strlen(key), nullptr, 10);
        }
    }
    return 1;
}

class TbResult {
  public:
    TbResult(VerilatedContext* context, std::string name)
        : context_(context), name_(std::move(name)), assert_errors_before_(context->errorCount()) {}

    void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
        if (errors_ < max_printed_) {
            va_list args;
            va_start(args, format);
            std::printf("  %s: ", name_.c_str());
            std::vprintf(format, args);
            std::printf("\n");
            va_end(args);
        }
        ++errors_;
    }

    void check(bool condition, const char* what) {
        ++checks_;
        if (!condition) fail("%s", what);
    }

    void count_check() { ++checks_; }
    long checks() const { return checks_; }

    // a run with too few checks is a failure, not a pass
    int finish(long min_checks) {
        const int assert_errors = context_->errorCount() - assert_errors_before_;
        const bool ok = errors_ == 0 && assert_errors == 0 && checks_ >= min_checks;
        if (checks_ < min_checks) {
            std::printf("  %s: only %ld checks, %ld needed\n", name_.c_str(), checks_, min_checks);
        }
        if (assert_errors) std::printf("  %s: %d assertion failures\n", name_.c_str(), assert_errors);
        std::printf("%s %s\n", ok ? "PASS" : "FAIL", name_.c_str());
        std::fflush(stdout);
        if (!coverage_saved_) write_coverage();
        return ok ? 0 : 1;
    }

    // the counters live in the model, so a bench that deletes its model before finish() saves them first
    void save_coverage() {
        write_coverage();
        coverage_saved_ = true;
    }

  private:
    // one file per test, so that tests running at once never share a file
    void write_coverage() {
#if VM_COVERAGE
        const char* folder = std::getenv("TKD_COVERAGE_DIR");
        if (folder == nullptr || *folder == '\0') return;
        const std::string path = std::string(folder) + "/" + name_ + ".dat";
        context_->coveragep()->write(path.c_str());
#endif
    }

    VerilatedContext* context_;
    std::string name_;
    long errors_ = 0;
    long checks_ = 0;
    long max_printed_ = 10;
    bool coverage_saved_ = false;
    int assert_errors_before_;
};

// wide port helpers, 32-bit words least significant first
template <typename T>
inline void port_set(T& port, const std::vector<uint32_t>& words) {
    uint64_t value = words.empty() ? 0 : words[0];
    if (words.size() > 1 && sizeof(T) > 4) value |= uint64_t(words[1]) << 32;
    port = static_cast<T>(value);
}

template <std::size_t N>
inline void port_set(VlWide<N>& port, const std::vector<uint32_t>& words) {
    for (std::size_t i = 0; i < N; ++i) port[i] = i < words.size() ? words[i] : 0;
}

template <typename T>
inline std::vector<uint32_t> port_get(const T& port, int width) {
    uint64_t value = static_cast<uint64_t>(port);
    std::vector<uint32_t> words((width + 31) / 32);
    for (std::size_t i = 0; i < words.size(); ++i) words[i] = uint32_t(value >> (32 * i));
    return words;
}

template <std::size_t N>
inline std::vector<uint32_t> port_get(const VlWide<N>& port, int width) {
    std::vector<uint32_t> words((width + 31) / 32);
    for (std::size_t i = 0; i < words.size(); ++i) words[i] = port[i];
    return words;
}

inline std::vector<uint32_t> random_word(std::mt19937_64& rng, int width) {
    std::vector<uint32_t> words((width + 31) / 32);
    for (auto& word : words) word = uint32_t(rng());
    if (width % 32) words.back() &= (1u << (width % 32)) - 1;
    return words;
}

// one field of a wide port, up to 64 bits
template <std::size_t N>
inline uint64_t port_get_field(const VlWide<N>& port, int lsb, int width) {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
        const int index = lsb + bit;
        value |= uint64_t((port[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
}

// one field of a packed per-lane port
template <typename T>
inline void port_set_field(T& port, int lsb, int width, uint32_t value) {
    const uint64_t mask = ((uint64_t(1) << width) - 1) << lsb;
    port = T((uint64_t(port) & ~mask) | ((uint64_t(value) << lsb) & mask));
}

template <std::size_t N>
inline void port_set_field(VlWide<N>& port, int lsb, int width, uint32_t value) {
    for (int bit = 0; bit < width; ++bit) {
        int index = lsb + bit;
        uint32_t& word = port[index / 32];
        word = (word & ~(1u << (index % 32))) | (((value >> bit) & 1u) << (index % 32));
    }
}
