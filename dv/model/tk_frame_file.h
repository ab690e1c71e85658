// =============================================================================
// tk_frame_file.h : reader for generated frame files
// =============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tkm {

struct FileFrame {
  int index = 0;
  int rows = 0;
  int length = 0;
  std::vector<int> dims;
  std::vector<std::vector<uint8_t>> cw;  // [row][column]
  std::vector<std::vector<uint8_t>> rx;
  std::vector<int> err;                  // descending
  std::vector<int> dec_ok;               // per row: 1 ok, 0 fail, -1 absent
  std::vector<std::vector<uint8_t>> dec;
  bool has_erasures = false;             // era lines present
  std::vector<std::vector<int>> erased;  // [row] flagged columns, descending
  std::vector<uint8_t> hdr;              // header sent, stream order (hdr line)
  std::vector<uint8_t> hdr_rx;           // header received (hdrrx line)
};

// Writes frames in the same text format (cw, rx, err, era, end lines)
void write_frame_file(const std::string& path, const std::vector<FileFrame>& frames);

// Throws std::runtime_error on a missing file or a malformed block
std::vector<FileFrame> read_frame_file(const std::string& path);

}  // namespace tkm
