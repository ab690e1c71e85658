// =============================================================================
// tb_frames.cpp : test frame construction and generator input
// =============================================================================
#include "tb_frames.h"

#include <algorithm>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "tb_regs.h"

namespace tb {

// -----------------------------------------------------------------------------
// Profiles
// -----------------------------------------------------------------------------
uint32_t cfg_word(const tkm::Profile& prof) {
  uint32_t word = 0;
  word |= (uint32_t(prof.rows) << TK_IRS_CFG_ROWS_SHIFT) & TK_IRS_CFG_ROWS_MASK;
  word |= (uint32_t(prof.length) << TK_IRS_CFG_LENGTH_SHIFT) & TK_IRS_CFG_LENGTH_MASK;
  word |= (uint32_t(prof.cap) << TK_IRS_CFG_CAP_SHIFT) & TK_IRS_CFG_CAP_MASK;
  word |= (uint32_t(prof.erasure_en) << TK_IRS_CFG_ERASURE_EN_SHIFT) & TK_IRS_CFG_ERASURE_EN_MASK;
  word |= (uint32_t(prof.policy) << TK_IRS_CFG_POLICY_SHIFT) & TK_IRS_CFG_POLICY_MASK;
  return word;
}

uint32_t dim_word(const tkm::Profile& prof, int half) {
  uint32_t word = 0;
  for (unsigned i = 0; i < TK_IRS_DIM_ROWS_PER_REG; ++i) {
    const int row = int(TK_IRS_DIM_ROWS_PER_REG) * half + int(i);
    word |= (uint32_t(prof.dim[row]) << TK_IRS_DIM_SHIFT(row)) & TK_IRS_DIM_MASK(row);
  }
  return word;
}

uint32_t trial_word(const tkm::TrialCfg& cfg, int word) {
  uint32_t value = 0;
  if (word == 0) {
    value |= (uint32_t(cfg.count) << TK_IRS_TRIAL0_TRIALS_SHIFT) & TK_IRS_TRIAL0_TRIALS_MASK;
    for (int k = 1; k <= tkm::kMaxTrials; ++k) {
      value |= (uint32_t(cfg.erase[k - 1]) << TK_IRS_TRIAL0_E_SHIFT(k)) & TK_IRS_TRIAL0_E_MASK(k);
    }
  } else {
    for (int k = 1; k <= tkm::kMaxTrials; ++k) {
      value |= (uint32_t(cfg.cap[k - 1]) << TK_IRS_TRIAL1_C_SHIFT(k)) & TK_IRS_TRIAL1_C_MASK(k);
    }
  }
  return value;
}

tkm::TrialCfg trial_cfg(uint32_t word0, uint32_t word1) {
  tkm::TrialCfg cfg;
  cfg.count = int((word0 & TK_IRS_TRIAL0_TRIALS_MASK) >> TK_IRS_TRIAL0_TRIALS_SHIFT);
  for (int k = 1; k <= tkm::kMaxTrials; ++k) {
    cfg.erase[k - 1] = int((word0 & TK_IRS_TRIAL0_E_MASK(k)) >> TK_IRS_TRIAL0_E_SHIFT(k));
    cfg.cap[k - 1] = int((word1 & TK_IRS_TRIAL1_C_MASK(k)) >> TK_IRS_TRIAL1_C_SHIFT(k));
  }
  return cfg;
}

tkm::TrialCfg make_trials(const std::vector<std::pair<int, int>>& erase_cap) {
  tkm::TrialCfg cfg;
  cfg.count = std::min<int>(int(erase_cap.size()), tkm::kMaxTrials);
  for (int k = 0; k < cfg.count; ++k) {
    cfg.erase[k] = erase_cap[size_t(k)].first;
    cfg.cap[k] = erase_cap[size_t(k)].second;
  }
  return cfg;
}

tkm::Profile make_profile(int rows, int length, const std::vector<int>& dims, int cap,
                          int policy) {
  tkm::Profile prof;
  prof.rows = rows;
  prof.length = length;
  prof.policy = policy;
  for (int r = 0; r < 8; ++r) {
    prof.dim[r] = dims.empty() ? 0 : dims[std::min<size_t>(r, dims.size() - 1)];
  }
  prof.cap = cap < 0 ? t_max(prof) : cap;
  return prof;
}

int t_guaranteed(const tkm::Profile& prof) {
  int t = 32;
  for (int r = 0; r < prof.rows; ++r) t = std::min(t, (prof.length - prof.dim[r]) / 2);
  return t;
}

int t_max(const tkm::Profile& prof) {
  int parity_sum = 0;
  int max_dim = 0;
  for (int r = 0; r < prof.rows; ++r) {
    parity_sum += prof.length - prof.dim[r];
    max_dim = std::max(max_dim, prof.dim[r]);
  }
  return std::min(parity_sum / (prof.rows + 1), prof.length - max_dim);
}

int info_symbols(const tkm::Profile& prof) {
  int count = 0;
  for (int r = 0; r < prof.rows; ++r) count += prof.dim[r];
  return count;
}

// -----------------------------------------------------------------------------
// Random helpers
// -----------------------------------------------------------------------------
int uniform(Rng& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

bool chance(Rng& rng, double p) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p;
}

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
Frame clean_frame(Rng& rng, int profile, const tkm::Profile& prof) {
  Frame frame;
  frame.kind = Kind::kGood;
  frame.profile = profile;
  frame.prof = prof;
  frame.truth = true;
  frame.info.resize(prof.rows);
  frame.cw.resize(prof.rows);
  for (int r = 0; r < prof.rows; ++r) {
    frame.info[r].resize(prof.dim[r]);
    for (auto& symbol : frame.info[r]) symbol = uint8_t(uniform(rng, 0, 255));
    frame.cw[r] = tkm::encode(frame.info[r], prof.length, prof.dim[r]);
  }
  frame.rx = frame.cw;
  frame.flags.assign(prof.rows, Row(prof.length, 0));
  return frame;
}

void add_column_errors(Rng& rng, Frame& frame, int t, const std::vector<int>& rows_hit,
                       bool proportional) {
  std::vector<int> columns(frame.prof.length);
  for (int c = 0; c < frame.prof.length; ++c) columns[c] = c;
  std::shuffle(columns.begin(), columns.end(), rng);
  columns.resize(t);

  const uint8_t factor = uint8_t(uniform(rng, 1, 255));
  for (int c : columns) {
    uint8_t first = 0;
    for (int r : rows_hit) {
      uint8_t value = uint8_t(uniform(rng, 1, 255));
      if (proportional && r == 1) value = tkm::gf_mul(first, factor);
      if (r == 0) first = value;
      frame.rx[r][c] ^= value;
    }
  }
  frame.errors = t;
}

void add_erasures(Rng& rng, Frame& frame, int count, bool on_errors) {
  for (int i = 0; i < count; ++i) {
    const int r = uniform(rng, 0, frame.prof.rows - 1);
    int c = uniform(rng, 0, frame.prof.length - 1);
    if (on_errors) {
      for (int probe = 0; probe < frame.prof.length; ++probe) {
        const int column = (c + probe) % frame.prof.length;
        if (frame.rx[r][column] != frame.cw[r][column] && !frame.flags[r][column]) {
          c = column;
          break;
        }
      }
    }
    frame.flags[r][c] = 1;
  }
}

void corrupt_symbol(Rng& rng, Frame& frame, int row, int column) {
  frame.rx[row][column] ^= uint8_t(uniform(rng, 1, 255));
}

void flag_columns(Rng& rng, Frame& frame, int row, const std::vector<int>& columns, bool corrupt) {
  for (int c : columns) {
    frame.flags[row][c] = 1;
    if (corrupt) corrupt_symbol(rng, frame, row, c);
  }
}

void add_row_erasures(Rng& rng, Frame& frame, int row, int count, double corrupt) {
  // No draw at all for zero, so frames without erasures keep their random stream
  if (count <= 0) return;
  std::vector<int> free;
  for (int c = 0; c < frame.prof.length; ++c) {
    if (!frame.flags[row][c]) free.push_back(c);
  }
  std::shuffle(free.begin(), free.end(), rng);
  free.resize(std::min<size_t>(free.size(), size_t(std::max(0, count))));
  for (int c : free) {
    frame.flags[row][c] = 1;
    if (chance(rng, corrupt)) corrupt_symbol(rng, frame, row, c);
  }
}

void set_reliability(Rng& rng, Frame& frame, Reliability kind) {
  const int rows = frame.prof.rows;
  const int length = frame.prof.length;
  frame.rel.assign(rows, Row(length, 0));
  for (int r = 0; r < rows; ++r) {
    for (int c = 0; c < length; ++c) {
      const bool error = !frame.cw.empty() && frame.rx[r][c] != frame.cw[r][c];
      int value = uniform(rng, 0, tkm::kRelMax);
      if (kind == Reliability::kIdeal) value = error ? uniform(rng, 0, 1) : uniform(rng, 2, 7);
      frame.rel[r][c] = uint8_t(value);
    }
  }
}

std::vector<int> ranked_trial_columns(const Frame& frame, const tkm::Profile& prof,
                                      bool erasures_on, int k) {
  if (k < 1 || k > tkm::kMaxTrials) return {};
  struct Candidate {
    int score;
    int column;
  };
  std::vector<Candidate> ranking;
  for (int c = 0; c < prof.length; ++c) {
    bool flagged = false;
    int score = 0;
    for (int r = 0; r < prof.rows; ++r) {
      flagged = flagged || (erasures_on && frame.flags[r][c]);
      score += frame.rel.empty() ? tkm::kRelMax : frame.rel[r][c];
    }
    if (!flagged) ranking.push_back({score, c});
  }
  std::sort(ranking.begin(), ranking.end(), [](const Candidate& a, const Candidate& b) {
    return a.score != b.score ? a.score < b.score : a.column > b.column;
  });
  const int erase = prof.trial.erase[k - 1];
  if (erase <= 0 || int(ranking.size()) < erase) return {};
  std::vector<int> columns;
  for (int i = 0; i < erase; ++i) columns.push_back(ranking[size_t(i)].column);
  std::sort(columns.rbegin(), columns.rend());
  return columns;
}

Errata errata_of(const Frame& frame, const tkm::Profile& prof, bool erasures_on) {
  Errata errata;
  errata.erased.assign(prof.rows, 0);
  for (int r = 0; r < prof.rows; ++r) {
    const int parity = prof.length - prof.dim[r];
    if (erasures_on) {
      for (int c = 0; c < prof.length; ++c) errata.erased[r] += frame.flags[r][c] ? 1 : 0;
    }
    errata.overflow = errata.overflow || errata.erased[r] > parity;
    errata.flags_taken += std::min(errata.erased[r], parity);
  }
  if (!frame.truth) return errata;
  for (int c = 0; c < prof.length; ++c) {
    bool error = false;
    for (int r = 0; r < prof.rows; ++r) {
      const bool differs = frame.rx[r][c] != frame.cw[r][c];
      errata.changed += differs ? 1 : 0;
      if (differs && !(erasures_on && frame.flags[r][c])) error = true;
    }
    errata.columns += error ? 1 : 0;
  }
  errata.within = !errata.overflow && errata.columns <= prof.cap;
  for (int r = 0; r < prof.rows; ++r) {
    const int parity = prof.length - prof.dim[r];
    if (2 * errata.columns + errata.erased[r] > parity) errata.within = false;
  }
  return errata;
}

int trial_radius_of(const tkm::Profile& prof, const Errata& errata, int k) {
  const int erase = prof.trial.erase[k - 1];
  int sum = 0;
  int smallest = 64;
  for (int r = 0; r < prof.rows; ++r) {
    const int left = prof.length - prof.dim[r] - errata.erased[r] - erase;
    sum += left;
    smallest = std::min(smallest, left);
  }
  if (smallest < 0) return -1;
  return std::min(prof.trial.cap[k - 1], std::min(sum / (prof.rows + 1), smallest));
}

TrialErrata trial_errata_of(const Frame& frame, const tkm::Profile& prof, bool erasures_on,
                            const std::vector<int>& trial_cols, int k) {
  TrialErrata result;
  const Errata errata = errata_of(frame, prof, erasures_on);
  if (!frame.truth || errata.overflow) return result;
  std::vector<bool> erased(size_t(prof.length), false);
  for (int c : trial_cols) erased[size_t(c)] = true;
  for (int c = 0; c < prof.length; ++c) {
    bool error = false;
    for (int r = 0; r < prof.rows; ++r) {
      const bool flagged = erasures_on && frame.flags[r][c];
      if (frame.rx[r][c] != frame.cw[r][c] && !flagged && !erased[size_t(c)]) error = true;
    }
    result.columns += error ? 1 : 0;
  }
  const int radius = trial_radius_of(prof, errata, k);
  result.within = radius >= 0 && result.columns <= radius;
  for (int r = 0; r < prof.rows; ++r) {
    const int parity = prof.length - prof.dim[r];
    const int count = errata.erased[r] + int(trial_cols.size());
    if (2 * result.columns + count > parity) result.within = false;
  }
  return result;
}

std::vector<uint8_t> modified_syndromes(const Row& row, int dim, const Row& flags) {
  const std::vector<uint8_t> syn = tkm::syndromes(row, dim);
  std::vector<uint8_t> psi = {1};
  for (size_t c = 0; c < flags.size(); ++c) {
    if (!flags[c]) continue;
    const uint8_t x = tkm::gf_alpha_pow(int(c));
    std::vector<uint8_t> next(psi.size() + 1, 0);
    for (size_t j = 0; j < psi.size(); ++j) {
      next[j] ^= psi[j];
      next[j + 1] ^= tkm::gf_mul(psi[j], x);
    }
    psi = next;
  }
  const int erased = int(psi.size()) - 1;
  std::vector<uint8_t> modified;
  for (int k = erased; k < int(syn.size()); ++k) {
    uint8_t sum = 0;
    for (int j = 0; j <= erased; ++j) sum ^= tkm::gf_mul(psi[j], syn[k - j]);
    modified.push_back(sum);
  }
  return modified;
}

void build_beats(Rng& rng, Frame& frame) {
  const int rows = frame.prof.rows;
  const int length = frame.prof.length;
  const int count = tkm::frame_beats(rows, length);
  frame.beats.assign(count, tkm::InBeat{});

  // Padding and later profile fields are random because the block ignores them
  for (auto& beat : frame.beats) {
    for (auto& lane : beat.data) lane = uint8_t(uniform(rng, 0, 255));
    beat.flags = uint16_t(uniform(rng, 0, 0xffff));
    beat.profile = uint8_t(uniform(rng, 0, 15));
  }
  for (int c = length - 1; c >= 0; --c) {
    for (int r = 0; r < rows; ++r) {
      const int s = (length - 1 - c) * rows + r;
      auto& beat = frame.beats[s / 16];
      beat.data[s % 16] = frame.rx[r][c];
      if (frame.flags[r][c]) {
        beat.flags |= uint16_t(1u << (s % 16));
      } else {
        beat.flags &= uint16_t(~(1u << (s % 16)));
      }
    }
  }
  frame.beats.front().profile = uint8_t(frame.profile);
  frame.beats.back().last = true;

  // REL in padding lanes is random, drawn only for frames that carry REL
  if (!frame.rel.empty()) {
    for (auto& beat : frame.beats) {
      for (auto& lane : beat.rel) lane = uint8_t(uniform(rng, 0, tkm::kRelMax));
    }
    for (int c = length - 1; c >= 0; --c) {
      for (int r = 0; r < rows; ++r) {
        const int s = (length - 1 - c) * rows + r;
        frame.beats[s / 16].rel[s % 16] = uint8_t(frame.rel[r][c] & tkm::kRelMax);
      }
    }
  }
  if (!frame.header) return;

  // Header beats ahead, HEADER sampled on the first beat only
  std::vector<tkm::InBeat> head(tkm::kHdrBeats);
  for (auto& beat : head) {
    beat.flags = uint16_t(uniform(rng, 0, 0xffff));
    beat.profile = uint8_t(uniform(rng, 0, 15));
  }
  for (int s = 0; s < tkm::kHdrLength; ++s) head[s / 16].data[s % 16] = frame.hdr_rx[s];
  if (!frame.rel.empty()) {
    for (auto& beat : head) {
      for (auto& lane : beat.rel) lane = uint8_t(uniform(rng, 0, tkm::kRelMax));
    }
  }
  head[0].profile = uint8_t(frame.profile);
  head[0].header = true;
  for (auto& beat : frame.beats) beat.header = chance(rng, 0.5);
  frame.beats.insert(frame.beats.begin(), head.begin(), head.end());
}

tkm::HeaderWord header_word(Rng& rng, const tkm::HeaderInfo& info, int errors) {
  tkm::HeaderWord word = tkm::header_encode(info);
  std::vector<int> positions(tkm::kHdrLength);
  for (int s = 0; s < tkm::kHdrLength; ++s) positions[s] = s;
  std::shuffle(positions.begin(), positions.end(), rng);
  for (int i = 0; i < errors && i < tkm::kHdrLength; ++i) {
    word[positions[i]] ^= uint8_t(uniform(rng, 1, 255));
  }
  return word;
}

void set_header(Rng& rng, Frame& frame, int errors) {
  frame.header = true;
  frame.hdr_errors = errors;
  frame.hdr_rx = header_word(rng, tkm::header_info(frame.prof), errors);
}

std::vector<tkm::InBeat> data_beats(const Frame& frame) {
  if (!frame.header) return frame.beats;
  if (frame.beats.size() <= size_t(tkm::kHdrBeats)) return {};
  return std::vector<tkm::InBeat>(frame.beats.begin() + tkm::kHdrBeats, frame.beats.end());
}

void make_short(Rng& rng, Frame& frame) {
  const int first = frame.header ? tkm::kHdrBeats + 1 : 1;
  const int keep = uniform(rng, first, int(frame.beats.size()) - 1);
  frame.beats.resize(keep);
  frame.beats.back().last = true;
  frame.kind = Kind::kShort;
}

void make_long(Rng& rng, Frame& frame) {
  frame.beats.back().last = false;
  const int extra = uniform(rng, 1, 6);
  for (int i = 0; i < extra; ++i) {
    tkm::InBeat beat;
    for (auto& lane : beat.data) lane = uint8_t(uniform(rng, 0, 255));
    beat.profile = uint8_t(uniform(rng, 0, 15));
    frame.beats.push_back(beat);
  }
  frame.beats.back().last = true;
  frame.kind = Kind::kLong;
}

Frame noise_frame(Rng& rng, int profile, int beats) {
  Frame frame;
  frame.kind = Kind::kNoise;
  frame.profile = profile;
  frame.beats.assign(beats, tkm::InBeat{});
  for (auto& beat : frame.beats) {
    for (auto& lane : beat.data) lane = uint8_t(uniform(rng, 0, 255));
    beat.profile = uint8_t(uniform(rng, 0, 15));
  }
  frame.beats.front().profile = uint8_t(profile);
  frame.beats.back().last = true;
  return frame;
}

Rows unpack_info(const tkm::Profile& prof, const std::vector<tkm::OutBeat>& beats) {
  Rows info(prof.rows);
  size_t index = 0;
  for (int c = prof.length - 1; c >= 0; --c) {
    for (int r = 0; r < prof.rows; ++r) {
      if (c < prof.length - prof.dim[r]) continue;
      const size_t beat = index / 16;
      info[r].push_back(beat < beats.size() ? beats[beat].data[index % 16] : 0);
      ++index;
    }
  }
  return info;
}

Rows unpack_info_flags(const tkm::Profile& prof, const std::vector<tkm::OutBeat>& beats) {
  Rows flags(prof.rows);
  size_t index = 0;
  for (int c = prof.length - 1; c >= 0; --c) {
    for (int r = 0; r < prof.rows; ++r) {
      if (c < prof.length - prof.dim[r]) continue;
      const size_t beat = index / 16;
      flags[r].push_back(beat < beats.size() ? uint8_t((beats[beat].flags >> (index % 16)) & 1u) : 0);
      ++index;
    }
  }
  return flags;
}

// -----------------------------------------------------------------------------
// Generator input
// -----------------------------------------------------------------------------
namespace {

bool parse_hex(const std::string& text, int length, Row* row) {
  if (int(text.size()) != 2 * length) return false;
  row->resize(length);
  for (int i = 0; i < length; ++i) {
    (*row)[i] = uint8_t(std::stoul(text.substr(2 * i, 2), nullptr, 16));
  }
  return true;
}

}  // namespace

std::vector<Frame> read_generator_file(const std::string& path, std::string* error) {
  std::vector<Frame> frames;
  std::ifstream in(path);
  if (!in) {
    *error = "cannot open " + path;
    return frames;
  }

  std::string line;
  Frame frame;
  int line_number = 0;
  auto bad = [&](const std::string& what) {
    *error = path + ":" + std::to_string(line_number) + ": " + what;
    frames.clear();
    return frames;
  };

  while (std::getline(in, line)) {
    ++line_number;
    std::istringstream words(line);
    std::string key;
    words >> key;
    if (key.empty()) continue;

    if (key == "frame") {
      frame = Frame{};
      std::string label;
      int index = 0;
      int rows = 0;
      int length = 0;
      words >> index >> label >> rows >> label >> length >> label;
      std::vector<int> dims(rows);
      for (auto& k : dims) words >> k;
      if (!words || rows < 1 || rows > 8) return bad("bad frame line");
      frame.prof = make_profile(rows, length, dims, -1, 0);
      frame.name = path + " frame " + std::to_string(index);
      frame.truth = true;
      frame.cw.assign(rows, Row());
      frame.rx.assign(rows, Row());
      frame.flags.assign(rows, Row(length, 0));
      frame.galois_ok.assign(rows, false);
      frame.galois_cw.assign(rows, Row());
    } else if (key == "cw" || key == "rx") {
      int r = -1;
      std::string hex;
      words >> r >> hex;
      if (r < 0 || r >= frame.prof.rows) return bad("bad row");
      Row& row = key == "cw" ? frame.cw[r] : frame.rx[r];
      if (!parse_hex(hex, frame.prof.length, &row)) return bad("bad symbols");
    } else if (key == "era") {
      int r = -1;
      std::string list;
      words >> r >> list;
      if (r < 0 || r >= frame.prof.rows || list.empty()) return bad("bad erasure line");
      if (list != "-") {
        std::stringstream columns(list);
        std::string item;
        while (std::getline(columns, item, ',')) {
          const int c = std::atoi(item.c_str());
          if (item.empty() || c < 0 || c >= frame.prof.length) return bad("bad erased column");
          frame.flags[r][c] = 1;
        }
      }
      frame.prof.erasure_en = 1;
    } else if (key == "err") {
      std::string list;
      words >> list;
      frame.errors = list == "-" ? 0 : int(std::count(list.begin(), list.end(), ',')) + 1;
    } else if (key == "dec") {
      int r = -1;
      std::string result;
      std::string hex;
      words >> r >> result;
      if (r < 0 || r >= frame.prof.rows) return bad("bad row");
      frame.galois = true;
      if (result == "ok") {
        words >> hex;
        if (!parse_hex(hex, frame.prof.length, &frame.galois_cw[r])) return bad("bad decode");
        frame.galois_ok[r] = true;
      }
    } else if (key == "rel") {
      int r = -1;
      std::string digits;
      words >> r >> digits;
      if (r < 0 || r >= frame.prof.rows || int(digits.size()) != frame.prof.length) {
        return bad("bad rel line");
      }
      if (frame.rel.empty()) frame.rel.assign(frame.prof.rows, Row(frame.prof.length, 7));
      for (int c = 0; c < frame.prof.length; ++c) {
        const int value = digits[size_t(c)] - '0';
        if (value < 0 || value > tkm::kRelMax) return bad("bad REL digit");
        frame.rel[r][c] = uint8_t(value);
      }
    } else if (key == "trials") {
      std::string label;
      int cap = -1;
      words >> label >> cap;
      std::vector<std::pair<int, int>> pairs;
      int erase = 0;
      int radius = 0;
      while (words >> erase >> radius) pairs.emplace_back(erase, radius);
      if (label != "cap" || cap < 0 || pairs.empty() || pairs.size() > size_t(tkm::kMaxTrials)) {
        return bad("bad trials line");
      }
      frame.prof.cap = cap;
      frame.prof.trial = make_trials(pairs);
      frame.gen_trial_cols.assign(pairs.size(), {});
    } else if (key == "tcol") {
      int k = 0;
      std::string list;
      words >> k >> list;
      if (k < 1 || k > int(frame.gen_trial_cols.size()) || list.empty()) return bad("bad tcol line");
      auto& columns = frame.gen_trial_cols[size_t(k - 1)];
      columns.clear();
      if (list != "-") {
        std::stringstream items(list);
        std::string item;
        while (std::getline(items, item, ',')) {
          const int c = std::atoi(item.c_str());
          if (item.empty() || c < 0 || c >= frame.prof.length) return bad("bad trial column");
          columns.push_back(c);
        }
      }
    } else if (key == "tdec") {
      words >> frame.gen_trial;
      if (!words || frame.gen_trial < 0 || frame.gen_trial > tkm::kMaxTrials) {
        return bad("bad tdec line");
      }
    } else if (key == "hdr") {
      std::string hex;
      words >> hex;
      Row sent;
      if (!parse_hex(hex, tkm::kHdrLength, &sent)) return bad("bad header");
      const tkm::HeaderWord model = tkm::header_encode(tkm::header_info(frame.prof));
      if (!std::equal(sent.begin(), sent.end(), model.begin())) {
        return bad("header differs from the model's encoding");
      }
    } else if (key == "hdrrx") {
      std::string hex;
      words >> hex;
      Row received;
      if (!parse_hex(hex, tkm::kHdrLength, &received)) return bad("bad received header");
      frame.header = true;
      std::copy(received.begin(), received.end(), frame.hdr_rx.begin());
      const tkm::HeaderWord sent = tkm::header_encode(tkm::header_info(frame.prof));
      frame.hdr_errors = 0;
      for (int s = 0; s < tkm::kHdrLength; ++s) frame.hdr_errors += sent[s] != frame.hdr_rx[s];
    } else if (key == "end") {
      frame.info.assign(frame.prof.rows, Row());
      for (int r = 0; r < frame.prof.rows; ++r) {
        if (frame.cw[r].empty() || frame.rx[r].empty()) return bad("missing row");
        for (int c = frame.prof.length - 1; c >= frame.prof.length - frame.prof.dim[r]; --c) {
          frame.info[r].push_back(frame.cw[r][c]);
        }
      }
      frames.push_back(frame);
    } else {
      return bad("unknown line " + key);
    }
  }
  if (frames.empty()) *error = path + ": no frames";
  return frames;
}

}  // namespace tb
