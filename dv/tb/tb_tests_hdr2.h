// =============================================================================
// tb_tests_hdr2.h : header frame corner cases
// =============================================================================
#ifndef TB_TESTS_HDR2_H
#define TB_TESTS_HDR2_H

#include <string>

namespace tb {

bool header_corner_test_known(const std::string& test);

// Runs the test named by --test and prints its verdict line, returns the exit code
int run_header_corner_test(int argc, char** argv);

}  // namespace tb

#endif  // TB_TESTS_HDR2_H
