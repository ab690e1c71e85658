// =============================================================================
// tb_tests_trial2.h : trial erasure corner cases
// =============================================================================
#ifndef TB_TESTS_TRIAL2_H
#define TB_TESTS_TRIAL2_H

#include <string>

namespace tb {

bool trial_corner_test_known(const std::string& test);

// Runs the test named by --test and prints its verdict line, returns the exit code
int run_trial_corner_test(int argc, char** argv);

}  // namespace tb

#endif  // TB_TESTS_TRIAL2_H
