// =============================================================================
// tb_tests_hdr.h : header frame tests
// =============================================================================
#ifndef TB_TESTS_HDR_H
#define TB_TESTS_HDR_H

#include <string>

namespace tb {

bool header_test_known(const std::string& test);

// Runs the test named by --test and prints its verdict line, returns the exit code
int run_header_test(int argc, char** argv);

}  // namespace tb

#endif  // TB_TESTS_HDR_H
