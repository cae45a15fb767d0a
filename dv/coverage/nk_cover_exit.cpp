// ============================================================================
// nk_cover_exit.cpp : coverage write on an early exit
// ============================================================================

#include <filesystem>

#include "verilated.h"
#include "verilated_cov.h"

// The top-level testbench ends its run through the C library exit, which
// skips the coverage write at the end of main. The coverage build links with
// --wrap=exit, so the data is written here first.
extern "C" void __real_exit(int code);

extern "C" void __wrap_exit(int code) {
    const std::filesystem::path file{VerilatedCov::defaultFilename()};
    if (file.has_parent_path()) {
        std::error_code ignored;
        std::filesystem::create_directories(file.parent_path(), ignored);
    }
    VerilatedCov::write(file.string());
    __real_exit(code);
}
