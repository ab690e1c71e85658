// =============================================================================
// tb_tests_trial.h : trial erasure tests and measurements
// =============================================================================
#ifndef TB_TESTS_TRIAL_H
#define TB_TESTS_TRIAL_H

#include <string>

namespace tb {

bool trial_test_known(const std::string& test);

// Runs the test named by --test and prints its verdict line, returns the exit code
int run_trial_test(int argc, char** argv);

}  // namespace tb

#endif  // TB_TESTS_TRIAL_H
