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
  std::vector<std::vector<uint8_t>> rel; // [row][column] REL (rel lines), empty when absent
  bool has_trials = false;               // trials line present
  int cap = 0;                           // radius of the first pass
  std::vector<int> trial_erase;          // e_k
  std::vector<int> trial_cap;            // c_k
  std::vector<std::vector<int>> trial_cols;  // [k-1] columns of trial k, descending
  int trial_decided = -1;                // tdec line, -1 when absent
};

// Writes frames in the same text format (cw, rx, err, era, rel, end lines)
void write_frame_file(const std::string& path, const std::vector<FileFrame>& frames);

// Throws std::runtime_error on a missing file or a malformed block
std::vector<FileFrame> read_frame_file(const std::string& path);

}  // namespace tkm
