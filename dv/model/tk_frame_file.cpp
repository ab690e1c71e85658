// =============================================================================
// tk_frame_file.cpp : reader for generated frame files
// =============================================================================
#include "tk_frame_file.h"

#include <fstream>
#include <sstream>
#include <stdexcept>

namespace tkm {

namespace {

std::vector<uint8_t> parse_hex(const std::string& text, int length) {
  if (static_cast<int>(text.size()) != 2 * length) throw std::runtime_error("bad row width");
  std::vector<uint8_t> out(length);
  for (int i = 0; i < length; i++) {
    out[i] = static_cast<uint8_t>(std::stoi(text.substr(2 * i, 2), nullptr, 16));
  }
  return out;
}

std::vector<int> parse_columns(const std::string& list) {
  std::vector<int> cols;
  if (list == "-") return cols;
  std::istringstream items(list);
  std::string item;
  while (std::getline(items, item, ',')) cols.push_back(std::stoi(item));
  return cols;
}

// One decimal digit 0..7 per column
std::vector<uint8_t> parse_rel(const std::string& text, int length) {
  if (static_cast<int>(text.size()) != length) throw std::runtime_error("bad rel width");
  std::vector<uint8_t> out(length);
  for (int i = 0; i < length; i++) {
    if (text[i] < '0' || text[i] > '7') throw std::runtime_error("bad rel digit");
    out[i] = static_cast<uint8_t>(text[i] - '0');
  }
  return out;
}

}  // namespace

std::vector<FileFrame> read_frame_file(const std::string& path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  std::vector<FileFrame> frames;
  FileFrame* cur = nullptr;
  std::string line;
  int line_no = 0;
  while (std::getline(in, line)) {
    line_no++;
    std::istringstream ss(line);
    std::string key;
    if (!(ss >> key)) continue;
    try {
      if (key == "frame") {
        frames.emplace_back();
        cur = &frames.back();
        std::string word;
        ss >> cur->index >> word >> cur->rows >> word >> cur->length >> word;
        int k;
        while (ss >> k) cur->dims.push_back(k);
        if (static_cast<int>(cur->dims.size()) != cur->rows) throw std::runtime_error("dims");
        cur->cw.assign(cur->rows, {});
        cur->rx.assign(cur->rows, {});
        cur->dec.assign(cur->rows, {});
        cur->dec_ok.assign(cur->rows, -1);
        cur->erased.assign(cur->rows, {});
        continue;
      }
      if (!cur) throw std::runtime_error("line outside a frame");
      if (key == "cw" || key == "rx") {
        int r;
        std::string hex;
        ss >> r >> hex;
        auto& dst = key == "cw" ? cur->cw : cur->rx;
        dst.at(r) = parse_hex(hex, cur->length);
      } else if (key == "err") {
        std::string list;
        ss >> list;
        if (list != "-") {
          std::istringstream cols(list);
          std::string item;
          while (std::getline(cols, item, ',')) cur->err.push_back(std::stoi(item));
        }
      } else if (key == "era") {
        int r;
        std::string list;
        ss >> r >> list;
        cur->has_erasures = true;
        if (list != "-") {
          std::istringstream cols(list);
          std::string item;
          while (std::getline(cols, item, ',')) cur->erased.at(r).push_back(std::stoi(item));
        }
      } else if (key == "dec") {
        int r;
        std::string verdict;
        ss >> r >> verdict;
        cur->dec_ok.at(r) = verdict == "ok";
        if (verdict == "ok") {
          std::string hex;
          ss >> hex;
          cur->dec.at(r) = parse_hex(hex, cur->length);
        }
      } else if (key == "rel") {
        int r;
        std::string digits;
        ss >> r >> digits;
        if (cur->rel.empty()) cur->rel.assign(cur->rows, {});
        cur->rel.at(r) = parse_rel(digits, cur->length);
      } else if (key == "trials") {
        std::string word;
        ss >> word >> cur->cap;
        if (word != "cap") throw std::runtime_error("trials without cap");
        int erase, cap;
        while (ss >> erase >> cap) {
          cur->trial_erase.push_back(erase);
          cur->trial_cap.push_back(cap);
        }
        cur->has_trials = true;
        cur->trial_cols.assign(cur->trial_erase.size(), {});
      } else if (key == "tcol") {
        int k;
        std::string list;
        ss >> k >> list;
        if (k < 1 || k > static_cast<int>(cur->trial_cols.size())) {
          throw std::runtime_error("tcol outside the trials");
        }
        cur->trial_cols[k - 1] = parse_columns(list);
      } else if (key == "tdec") {
        ss >> cur->trial_decided;
      } else if (key == "hdr" || key == "hdrrx") {
        std::string hex;
        ss >> hex;
        (key == "hdr" ? cur->hdr : cur->hdr_rx) = parse_hex(hex, 32);
      } else if (key == "end") {
        for (int r = 0; r < cur->rows; r++) {
          if (cur->cw[r].empty() || cur->rx[r].empty()) throw std::runtime_error("missing row");
          if (!cur->rel.empty() && cur->rel[r].empty()) throw std::runtime_error("missing rel");
        }
        cur = nullptr;
      } else {
        throw std::runtime_error("unknown key " + key);
      }
    } catch (const std::exception& e) {
      throw std::runtime_error(path + ":" + std::to_string(line_no) + ": " + e.what());
    }
  }
  if (cur) throw std::runtime_error(path + ": frame without end");
  return frames;
}

namespace {

std::string hex_row(const std::vector<uint8_t>& row) {
  static const char* digits = "0123456789abcdef";
  std::string s;
  for (uint8_t v : row) {
    s += digits[v >> 4];
    s += digits[v & 15];
  }
  return s;
}

std::string column_list(const std::vector<int>& cols) {
  if (cols.empty()) return "-";
  std::string s;
  for (size_t i = 0; i < cols.size(); i++) s += (i ? "," : "") + std::to_string(cols[i]);
  return s;
}

}  // namespace

void write_frame_file(const std::string& path, const std::vector<FileFrame>& frames) {
  std::ofstream out(path);
  if (!out) throw std::runtime_error("cannot write " + path);
  for (const FileFrame& f : frames) {
    out << "frame " << f.index << " rows " << f.rows << " length " << f.length << " dims";
    for (int k : f.dims) out << " " << k;
    out << "\n";
    for (int r = 0; r < f.rows; r++) out << "cw " << r << " " << hex_row(f.cw[r]) << "\n";
    for (int r = 0; r < f.rows; r++) out << "rx " << r << " " << hex_row(f.rx[r]) << "\n";
    out << "err " << column_list(f.err) << "\n";
    if (f.has_erasures) {
      for (int r = 0; r < f.rows; r++) out << "era " << r << " " << column_list(f.erased[r]) << "\n";
    }
    for (size_t r = 0; r < f.rel.size(); r++) {
      out << "rel " << r << " ";
      for (uint8_t v : f.rel[r]) out << static_cast<char>('0' + (v & 7));
      out << "\n";
    }
    out << "end\n";
  }
  if (!out) throw std::runtime_error("write failed on " + path);
}

}  // namespace tkm
