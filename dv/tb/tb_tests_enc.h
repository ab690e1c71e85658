// =============================================================================
// tb_tests_enc.h : encoder, register and build option tests
// =============================================================================
#ifndef TB_TESTS_ENC_H
#define TB_TESTS_ENC_H

#include <string>

namespace tb {

bool encoder_test_known(const std::string& test);

// Runs the test named by --test and prints its verdict line, returns the exit code
int run_encoder_test(int argc, char** argv);

}  // namespace tb

#endif  // TB_TESTS_ENC_H
