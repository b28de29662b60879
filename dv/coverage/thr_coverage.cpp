// Coverage data of a deleted model
#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <string>

#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

#define THR_QUOTE(text) #text
#define THR_NAME(name) THR_QUOTE(name)
#define THR_HEADER(name) THR_QUOTE(name.h)
#include THR_HEADER(THR_COVERAGE_MODEL)

namespace {
std::atomic<unsigned> written{0};
}

void std::default_delete<THR_COVERAGE_MODEL>::operator()(THR_COVERAGE_MODEL* model) const {
  // Name the file after the model, the process and the count of models before it
  const char* directory = std::getenv("THR_COVERAGE_DIR");
  if (directory == nullptr || *directory == '\0') {
    std::fprintf(stderr, "coverage: THR_COVERAGE_DIR is not set, no data written\n");
  } else {
    std::string file = std::string(directory) + "/" + THR_NAME(THR_COVERAGE_MODEL) + "-" +
                       std::to_string(getpid()) + "-" + std::to_string(written++) + ".dat";
    model->contextp()->coveragep()->write(file);
  }
  delete model;
}
