// Coverage data of a deleted model
#pragma once
#include <memory>

// Declare the deleter ahead of the testbench so that every std::unique_ptr of the model
// writes the model's counters while they still exist.
class THR_COVERAGE_MODEL;

namespace std {
template <>
struct default_delete<THR_COVERAGE_MODEL> {
  void operator()(THR_COVERAGE_MODEL* model) const;
};
}  // namespace std
