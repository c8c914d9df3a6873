// Coverage counts writer
#pragma once

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <filesystem>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Write one context's counts into the folder named by QD_COVERAGE_DIR. A harness can run several contexts in one
// process and several processes share the folder, so every file takes the process id and a running count.
inline void qd_coverage_write(VerilatedContext* context) {
  static int written = 0;
  const char* folder = std::getenv("QD_COVERAGE_DIR");
  if (!folder || !*folder) {
    std::printf("coverage: QD_COVERAGE_DIR is not set, counts not written\n");
    return;
  }

  // Name the file and write it
  std::filesystem::create_directories(folder);
  std::string name =
      std::string(folder) + "/run_" + std::to_string(getpid()) + "_" + std::to_string(written++) + ".dat";
  context->coveragep()->write(name);

  // Drop the written points, because the context keeps pointers into the model and a harness can build the next
  // model on the same context after this one is gone
  context->coveragep()->clear();
}
