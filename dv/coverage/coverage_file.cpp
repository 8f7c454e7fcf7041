// Moves the coverage file of a finished simulation into the folder named by
// XRT_COV_DIR under a name of its own, so that runs do not overwrite each other.
#include <cstdio>
#include <cstdlib>
#include <string>
#include <unistd.h>

namespace {
struct CoverageFileMover {
  ~CoverageFileMover() {
    const char* folder = std::getenv("XRT_COV_DIR");
    if (!folder || !*folder) return;
    const std::string target = std::string(folder) + "/" + std::to_string(getpid()) + ".dat";
    std::rename("coverage.dat", target.c_str());
  }
} mover;
}  // namespace
