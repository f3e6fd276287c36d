// =============================================================================
// wb_cov_file.cpp : names the coverage data file of a run
// =============================================================================
#include "verilated.h"

#include <cstdlib>
#include <string>
#include <unistd.h>

// A unique name in WB_COV_DIR. The file is created empty here, so a run that
// dies before its end leaves an empty file that the report refuses.
extern "C" void wb_cov_file_open() {
    const char* dir = std::getenv("WB_COV_DIR");
    if (!dir || !*dir) {
        VL_FATAL_MT(__FILE__, __LINE__, "", "WB_COV_DIR is not set in a coverage build");
    }
    std::string name = std::string(dir) + "/run_XXXXXX.dat";
    const int fd = mkstemps(&name[0], 4);
    if (fd < 0) VL_FATAL_MT(__FILE__, __LINE__, "", "cannot create a coverage data file");
    close(fd);
    Verilated::threadContextp()->coverageFilename(name);
}
