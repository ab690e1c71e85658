// =============================================================================
// tb_encoder.cpp : systematic encoder unit test
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtk_encoder.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Field and layout
// -----------------------------------------------------------------------------
constexpr int kFieldPoly   = 0x11d;
constexpr int kLanes       = 16;
constexpr int kProfiles    = 16;
constexpr int kMaxRows     = 8;
constexpr int kProfileBits = 85;
constexpr int kErrorLimit  = 20;

struct Field {
  uint8_t exp[512];
  int log[256];
  Field() {
    int value = 1;
    for (int e = 0; e < 255; e++) {
      exp[e] = uint8_t(value);
      exp[e + 255] = uint8_t(value);
      log[value] = e;
      value <<= 1;
      if (value & 0x100) value ^= kFieldPoly;
    }
    exp[510] = exp[0];
    exp[511] = exp[1];
    log[0] = -1;
  }
  uint8_t mul(uint8_t a, uint8_t b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }
};

const Field gf;

struct Profile {
  int rows = 1;
  int length = 32;
  int dim[kMaxRows] = {};
  int info() const {
    int sum = 0;
    for (int r = 0; r < rows; r++) sum += dim[r];
    return sum;
  }
  int in_beats() const { return (info() + 15) / 16; }
  int out_beats() const { return (rows * length + 15) / 16; }
};

// g(x) = prod over j = K..N-1 of (x - alpha^j), coefficient i at index i
std::vector<uint8_t> generator(int length, int dim) {
  std::vector<uint8_t> g(1, 1);
  for (int j = dim; j < length; j++) {
    std::vector<uint8_t> next(g.size() + 1, 0);
    uint8_t root = gf.exp[j % 255];
    for (size_t i = 0; i < g.size(); i++) {
      next[i + 1] ^= g[i];
      next[i] ^= gf.mul(g[i], root);
    }
    g = next;
  }
  return g;
}

// Remainder of u(x) x^p by g, remainder[c] is coefficient c
std::vector<uint8_t> remainder(const std::vector<uint8_t> &info, const std::vector<uint8_t> &g) {
  int p = int(g.size()) - 1;
  std::vector<uint8_t> state(p, 0);
  for (uint8_t u : info) {
    uint8_t feedback = u ^ state[p - 1];
    for (int j = p - 1; j > 0; j--) state[j] = state[j - 1] ^ gf.mul(feedback, g[j]);
    state[0] = gf.mul(feedback, g[0]);
  }
  return state;
}

// c(alpha^j) for the codeword, coefficient c at index c
uint8_t evaluate(const std::vector<uint8_t> &code, int j) {
  uint8_t sum = 0;
  for (int c = int(code.size()) - 1; c >= 0; c--) {
    sum = gf.mul(sum, gf.exp[j % 255]) ^ code[c];
  }
  return sum;
}

// Stream of the complete frame from the information stream
bool encode_frame(const Profile &prof, const std::vector<uint8_t> &info_stream,
                  std::vector<uint8_t> &frame) {
  int l = prof.rows;
  int n = prof.length;
  std::vector<std::vector<uint8_t>> rows(l);
  size_t next = 0;
  for (int s = 0; s < l * n; s++) {
    int r = s % l;
    int q = s / l;
    if (q < prof.dim[r]) rows[r].push_back(info_stream[next++]);
  }
  std::vector<std::vector<uint8_t>> code(l, std::vector<uint8_t>(n, 0));
  for (int r = 0; r < l; r++) {
    std::vector<uint8_t> g = generator(n, prof.dim[r]);
    std::vector<uint8_t> parity = remainder(rows[r], g);
    int p = n - prof.dim[r];
    for (int q = 0; q < prof.dim[r]; q++) code[r][n - 1 - q] = rows[r][q];
    for (int c = 0; c < p; c++) code[r][c] = parity[c];
    for (int j = prof.dim[r]; j < n; j++) {
      if (evaluate(code[r], j) != 0) return false;
    }
  }
  frame.assign(size_t(prof.out_beats()) * kLanes, 0);
  for (int s = 0; s < l * n; s++) frame[s] = code[s % l][n - 1 - s / l];
  return true;
}

// -----------------------------------------------------------------------------
// Stimulus records
// -----------------------------------------------------------------------------
enum Kind { kNormal, kShort, kLong, kUncommitted };

struct InFrame {
  int profile = 0;
  Kind kind = kNormal;
  std::vector<std::vector<uint8_t>> beats;
};

struct Expected {
  int profile = 0;
  int index = 0;
  Kind kind = kNormal;
  Profile prof;
  std::vector<uint8_t> frame;
};

struct Entry {
  Profile prof;
  bool valid = false;
  int bank = 0;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
struct Bench {
  Vtk_encoder *top;
  std::mt19937 rng;
  uint64_t cycle = 0;
  int errors = 0;

  Entry entries[kProfiles];
  uint32_t table[2][256][4] = {};
  bool rsp_pending = false;
  uint32_t rsp_data[8] = {};

  std::deque<InFrame> sends;
  std::vector<uint8_t> beat_now;
  bool beat_valid = false;
  int beat_user = 0;
  bool beat_last = false;
  size_t beat_index = 0;

  std::deque<Expected> expects;
  std::vector<std::vector<uint8_t>> collected;
  int frames_sent = 0;
  int frames_checked = 0;
  int len_err_expected = 0;
  int len_err_seen = 0;
  int done_seen = 0;
  int out_beats_total = 0;

  double p_valid = 1.0;
  double p_ready = 1.0;
  double p_gen_ready = 1.0;

  // Rate window
  bool measuring = false;
  uint64_t first_out_cycle = 0;
  uint64_t last_out_cycle = 0;
  int measured_beats = 0;
  std::string first_gap;

  explicit Bench(uint32_t seed) : rng(seed) {
    top = new Vtk_encoder;
    // A falling edge on the reset starts the asynchronous reset
    top->clk_i = 0;
    top->rst_ni = 1;
    drive_profiles();
    top->eval();
    top->rst_ni = 0;
    top->eval();
  }

  ~Bench() {
    top->final();
    delete top;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  void error(const std::string &text) {
    errors++;
    if (errors <= kErrorLimit) printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, text.c_str());
  }

  // ---------------------------------------------------------------------------
  // Profile and generator table ports
  // ---------------------------------------------------------------------------
  void set_bits(uint32_t *words, int lsb, int width, uint32_t value) {
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      uint32_t mask = 1u << (bit % 32);
      if ((value >> b) & 1) words[bit / 32] |= mask;
      else words[bit / 32] &= ~mask;
    }
  }

  void drive_profiles() {
    uint32_t words[43] = {};
    uint32_t valid = 0;
    uint32_t bank = 0;
    for (int p = 0; p < kProfiles; p++) {
      const Profile &prof = entries[p].prof;
      int lsb = p * kProfileBits;
      set_bits(words, lsb + 0, 4, prof.rows);
      set_bits(words, lsb + 4, 8, prof.length);
      for (int r = 0; r < kMaxRows; r++) set_bits(words, lsb + 21 + 8 * r, 8, prof.dim[r]);
      if (entries[p].valid) valid |= 1u << p;
      if (entries[p].bank) bank |= 1u << p;
    }
    for (int w = 0; w < 43; w++) top->profiles_i[w] = words[w];
    top->profile_valid_i = valid;
    top->gen_bank_i = bank;
  }

  void write_generators(int profile, int bank, const Profile &prof) {
    for (int r = 0; r < kMaxRows; r++) {
      std::vector<uint8_t> g;
      if (r < prof.rows) g = generator(prof.length, prof.dim[r]);
      int p = int(g.size()) - 1;
      for (int half = 0; half < 2; half++) {
        uint32_t *word = table[bank][(profile << 4) | (r << 1) | half];
        memset(word, 0, 16);
        for (int i = 0; i < 16; i++) {
          int coefficient = 16 * half + i;
          if (coefficient < p) word[i / 4] |= uint32_t(g[coefficient]) << (8 * (i % 4));
        }
      }
    }
  }

  bool busy(int profile, int bank) const { return (top->gen_busy_o >> (2 * profile + bank)) & 1; }

  // Commit into the idle bank once no frame reads it, then switch in one clock
  bool try_commit(int profile, const Profile &prof) {
    Entry &entry = entries[profile];
    int idle = entry.valid ? 1 - entry.bank : entry.bank ^ 1;
    if (busy(profile, idle)) return false;
    write_generators(profile, idle, prof);
    entry.prof = prof;
    entry.bank = idle;
    entry.valid = true;
    drive_profiles();
    return true;
  }

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  Profile random_profile(int rows, int length) {
    Profile prof;
    prof.rows = rows;
    prof.length = length;
    int most = std::min(32, length - 1);
    for (int r = 0; r < kMaxRows; r++) {
      int p;
      switch (pick(0, 5)) {
        case 0: p = 1; break;
        case 1: p = most; break;
        default: p = pick(1, most); break;
      }
      prof.dim[r] = r < rows ? length - p : pick(0, 255);
    }
    return prof;
  }

  void queue_frame(int profile, Kind kind) {
    InFrame frame;
    frame.profile = profile;
    frame.kind = kind;
    sends.push_back(frame);
  }

  // Beats are made when the frame starts, from the entry seen at that time
  void make_beats(InFrame &frame) {
    const Profile &prof = entries[frame.profile].prof;
    int expected_beats = prof.in_beats();
    int beats = expected_beats;
    if (frame.kind == kShort && expected_beats > 1) beats = pick(1, expected_beats - 1);
    if (frame.kind == kLong) beats = expected_beats + pick(1, 3);
    if (frame.kind == kUncommitted) beats = pick(1, 6);
    for (int b = 0; b < beats; b++) {
      std::vector<uint8_t> beat(kLanes);
      for (auto &symbol : beat) symbol = uint8_t(pick(0, 255));
      frame.beats.push_back(beat);
    }
  }

  // The captured entry decides the expected output
  void on_capture(const InFrame &frame) {
    const Entry &entry = entries[frame.profile];
    frames_sent++;
    if (!entry.valid) {
      len_err_expected++;
      return;
    }
    // The beats actually sent against the captured entry decide the length
    int expected_beats = entry.prof.in_beats();
    int sent = int(frame.beats.size());
    if (sent != expected_beats) len_err_expected++;
    Expected expected;
    expected.profile = frame.profile;
    expected.index = frames_sent;
    expected.kind = sent < expected_beats ? kShort : sent > expected_beats ? kLong : kNormal;
    expected.prof = entry.prof;
    std::vector<uint8_t> info(entry.prof.info(), 0);
    for (int i = 0; i < int(info.size()) && i < sent * kLanes; i++) {
      info[i] = frame.beats[i / kLanes][i % kLanes];
    }
    if (!encode_frame(entry.prof, info, expected.frame)) error("reference encoder gave a nonzero syndrome");
    expects.push_back(expected);
  }

  void check_frame() {
    if (expects.empty()) {
      error("output frame without an expected frame");
      collected.clear();
      return;
    }
    Expected expected = expects.front();
    expects.pop_front();
    size_t beats = expected.frame.size() / kLanes;
    if (collected.size() != beats) {
      error("frame " + std::to_string(expected.index) + ": " + std::to_string(collected.size()) +
            " beats, expected " + std::to_string(beats));
    }
    for (size_t b = 0; b < std::min(beats, collected.size()); b++) {
      for (int k = 0; k < kLanes; k++) {
        uint8_t want = expected.frame[b * kLanes + k];
        uint8_t seen = collected[b][k];
        if (want != seen) {
          char text[160];
          snprintf(text, sizeof text,
                   "frame %d (kind %d, l=%d N=%d) profile %d beat %zu lane %d: 0x%02x, expected 0x%02x",
                   expected.index, int(expected.kind), expected.prof.rows, expected.prof.length,
                   expected.profile, b, k, seen, want);
          error(text);
        }
      }
    }
    frames_checked++;
    collected.clear();
  }

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  void drive_inputs() {
    if (!beat_valid && !sends.empty() && chance(p_valid)) {
      InFrame &frame = sends.front();
      if (frame.beats.empty()) make_beats(frame);
      beat_now = frame.beats[beat_index];
      beat_user = beat_index == 0 ? frame.profile : pick(0, 15);
      beat_last = beat_index + 1 == frame.beats.size();
      beat_valid = true;
    }
    top->enc_in_tvalid_i = beat_valid;
    for (int w = 0; w < 4; w++) {
      uint32_t word = 0;
      if (beat_valid) {
        for (int i = 0; i < 4; i++) word |= uint32_t(beat_now[4 * w + i]) << (8 * i);
      }
      top->enc_in_tdata_i[w] = word;
    }
    top->enc_in_tuser_i = beat_valid ? beat_user : 0;
    top->enc_in_tlast_i = beat_valid && beat_last;
    top->enc_out_tready_i = chance(p_ready);
    top->gen_rd_ready_i = chance(p_gen_ready);
    top->gen_rsp_valid_i = rsp_pending;
    for (int w = 0; w < 8; w++) top->gen_rsp_data_i[w] = rsp_pending ? rsp_data[w] : 0;
  }

  void tick() {
    drive_inputs();
    top->clk_i = 0;
    top->eval();

    bool in_fire = top->enc_in_tvalid_i && top->enc_in_tready_o;
    bool out_fire = top->enc_out_tvalid_o && top->enc_out_tready_i;
    bool rd_fire = top->gen_rd_valid_o && top->gen_rd_ready_i;
    int rd_bank = top->gen_rd_bank_o;
    int rd_addr = top->gen_rd_addr_o;
    std::vector<uint8_t> out(kLanes);
    for (int k = 0; k < kLanes; k++) out[k] = uint8_t(top->enc_out_tdata_o[k / 4] >> (8 * (k % 4)));
    uint32_t out_user = top->enc_out_tuser_o;
    bool out_last = top->enc_out_tlast_o;
    bool len_err = top->len_err_o;
    bool frame_done = top->frame_done_o;

    top->clk_i = 1;
    top->eval();
    cycle++;

    rsp_pending = rd_fire;
    // One read returns both words of a row
    if (rd_fire) {
      memcpy(rsp_data, table[rd_bank][rd_addr << 1], 16);
      memcpy(rsp_data + 4, table[rd_bank][(rd_addr << 1) | 1], 16);
    }
    if (len_err) len_err_seen++;
    if (frame_done) done_seen++;

    if (in_fire) {
      if (beat_index == 0) on_capture(sends.front());
      beat_valid = false;
      beat_index++;
      if (beat_index == sends.front().beats.size()) {
        sends.pop_front();
        beat_index = 0;
      }
    }
    if (out_fire) {
      out_beats_total++;
      if (measuring) {
        if (measured_beats == 0) first_out_cycle = cycle;
        if (measured_beats != 0 && cycle != last_out_cycle + 1 && first_gap.empty()) {
          first_gap = std::to_string(cycle - last_out_cycle - 1) + " empty clocks before beat " +
                      std::to_string(collected.size()) + " of frame " +
                      std::to_string(expects.empty() ? -1 : expects.front().index);
        }
        last_out_cycle = cycle;
        measured_beats++;
      }
      int expected_profile = expects.empty() ? -1 : expects.front().profile;
      if (out_user != uint32_t(expected_profile) << 16) {
        char text[96];
        snprintf(text, sizeof text, "tuser 0x%05x, expected profile %d", out_user, expected_profile);
        error(text);
      }
      collected.push_back(out);
      if (out_last) check_frame();
    }
  }

  void reset(int cycles) {
    top->rst_ni = 0;
    for (int c = 0; c < cycles; c++) {
      tick();
      if (top->enc_in_tready_o || top->enc_out_tvalid_o || top->gen_rd_valid_o) {
        error("a port offers or accepts a transfer in reset");
      }
    }
    // In-flight frames and table responses are lost
    sends.clear();
    beat_valid = false;
    beat_index = 0;
    expects.clear();
    collected.clear();
    rsp_pending = false;
    len_err_expected = len_err_seen;
    done_seen = frames_checked;
    top->rst_ni = 1;
  }

  bool drain(uint64_t limit) {
    uint64_t stop = cycle + limit;
    while ((!sends.empty() || !expects.empty() || beat_valid) && cycle < stop) tick();
    for (int c = 0; c < 20; c++) tick();
    if (!sends.empty() || !expects.empty()) {
      error("time-out with " + std::to_string(sends.size()) + " frames unsent and " +
            std::to_string(expects.size()) + " frames not output");
      return false;
    }
    return true;
  }
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
const int kLengths[] = {32, 100, 250, 255};

// Every l and N, heterogeneous K, profiles committed while frames flow
void random_traffic(Bench &bench, int rounds) {
  int commits = 0;
  for (int round = 0; round < rounds; round++) {
    for (int rows = 1; rows <= kMaxRows; rows++) {
      for (int length : kLengths) {
        int profile = bench.pick(0, 13);
        Profile prof = bench.random_profile(rows, length);
        while (!bench.try_commit(profile, prof)) bench.tick();
        commits++;
        bench.p_valid = bench.pick(3, 10) / 10.0;
        bench.p_ready = bench.pick(3, 10) / 10.0;
        bench.p_gen_ready = bench.pick(5, 10) / 10.0;
        int frames = bench.pick(2, 6);
        for (int f = 0; f < frames; f++) {
          int pick = bench.pick(0, 9);
          int target = pick < 6 ? profile : bench.pick(0, 13);
          if (!bench.entries[target].valid) target = profile;
          Kind kind = kNormal;
          int roll = bench.pick(0, 19);
          if (roll == 0) kind = kShort;
          if (roll == 1) kind = kLong;
          if (roll == 2) {
            kind = kUncommitted;
            target = bench.pick(14, 15);
          }
          bench.queue_frame(target, kind);
        }
        // Let traffic overlap the next commit
        for (int c = bench.pick(0, 40); c > 0; c--) bench.tick();
      }
    }
  }
  bench.drain(2000000);
  printf("random traffic: %d commits, %d frames sent, %d checked\n", commits, bench.frames_sent,
         bench.frames_checked);
}

// Back-to-back frames of one profile, source and sink always ready
double full_rate(Bench &bench, int rows, int frames) {
  int profile = 13;
  Profile prof = bench.random_profile(rows, 255);
  while (!bench.try_commit(profile, prof)) bench.tick();
  bench.p_valid = 1.0;
  bench.p_ready = 1.0;
  bench.p_gen_ready = 1.0;
  bench.drain(100000);
  bench.measuring = true;
  bench.measured_beats = 0;
  for (int f = 0; f < frames; f++) bench.queue_frame(profile, kNormal);
  bench.drain(100000);
  bench.measuring = false;
  uint64_t span = bench.last_out_cycle - bench.first_out_cycle + 1;
  double rate = 16.0 * bench.measured_beats / double(span);
  printf("full rate l=%d N=255: %d beats in %llu clocks, %.2f symbols per clock\n", rows,
         bench.measured_beats, (unsigned long long)span, rate);
  if (bench.measured_beats != frames * prof.out_beats()) bench.error("full-rate run lost beats");
  if (uint64_t(bench.measured_beats) != span) {
    bench.error("full-rate run at l=" + std::to_string(rows) + " has idle output clocks");
  }
  return rate;
}

// Two profiles in turn, both vector buffers in use
void alternating(Bench &bench, int rows, int frames) {
  Profile first = bench.random_profile(rows, 255);
  Profile second = bench.random_profile(rows, 255);
  while (!bench.try_commit(11, first)) bench.tick();
  while (!bench.try_commit(12, second)) bench.tick();
  bench.drain(100000);
  bench.measuring = true;
  bench.measured_beats = 0;
  for (int f = 0; f < frames; f++) bench.queue_frame(f % 2 ? 12 : 11, kNormal);
  bench.drain(100000);
  bench.measuring = false;
  uint64_t span = bench.last_out_cycle - bench.first_out_cycle + 1;
  printf("alternating profiles l=%d N=255: %.2f symbols per clock\n", rows,
         16.0 * bench.measured_beats / double(span));
}

// A new profile on every frame, each frame deriving its own vectors
double cycling(Bench &bench, const std::vector<int> &rows, int frames) {
  const int first = 2;
  const int count = int(rows.size());
  int out_beats = 0;
  for (int i = 0; i < count; i++) {
    Profile prof = bench.random_profile(rows[size_t(i)], 255);
    while (!bench.try_commit(first + i, prof)) bench.tick();
  }
  bench.p_valid = 1.0;
  bench.p_ready = 1.0;
  bench.p_gen_ready = 1.0;
  bench.drain(100000);
  bench.measuring = true;
  bench.measured_beats = 0;
  bench.first_gap.clear();
  for (int f = 0; f < frames; f++) {
    bench.queue_frame(first + f % count, kNormal);
    out_beats += bench.entries[first + f % count].prof.out_beats();
  }
  bench.drain(100000);
  bench.measuring = false;
  uint64_t span = bench.last_out_cycle - bench.first_out_cycle + 1;
  double rate = 16.0 * bench.measured_beats / double(span);
  std::string list;
  for (int r : rows) list += (list.empty() ? "" : " ") + std::to_string(r);
  printf("%d profiles in turn, l = %s, N=255: %d beats in %llu clocks, %.2f symbols per clock\n",
         count, list.c_str(), bench.measured_beats, (unsigned long long)span, rate);
  if (bench.measured_beats != out_beats) bench.error("profile cycling run lost beats");
  if (uint64_t(bench.measured_beats) != span) {
    bench.error("profile cycling run with l = " + list + " has idle output clocks, first " +
                bench.first_gap);
  }
  return rate;
}

// Reset while a frame is in flight, then traffic resumes
void reset_in_frame(Bench &bench) {
  for (int trial = 0; trial < 6; trial++) {
    bench.p_valid = 0.8;
    bench.p_ready = 0.7;
    int profile = bench.pick(0, 13);
    if (!bench.entries[profile].valid) continue;
    for (int f = 0; f < 3; f++) bench.queue_frame(profile, kNormal);
    for (int c = bench.pick(3, 60); c > 0; c--) bench.tick();
    bench.reset(bench.pick(1, 4));
    for (int f = 0; f < 3; f++) bench.queue_frame(profile, kNormal);
    bench.drain(200000);
  }
  printf("reset in frame: %d frames checked so far\n", bench.frames_checked);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  int rounds = 3;
  const char *arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = uint32_t(strtoul(strchr(arg, '=') + 1, nullptr, 10));
  arg = Verilated::commandArgsPlusMatch("rounds=");
  if (arg && *arg) rounds = atoi(strchr(arg, '=') + 1);

  Bench bench(seed);
  for (int c = 0; c < 4; c++) bench.tick();
  bench.top->rst_ni = 1;
  for (int c = 0; c < 4; c++) bench.tick();

  double rate1 = full_rate(bench, 1, 24);
  double rate3 = full_rate(bench, 3, 12);
  alternating(bench, 1, 40);
  double rate_cycle1 = cycling(bench, {1, 1, 1, 1}, 40);
  double rate_mixed = cycling(bench, {8, 1, 5, 1, 7, 1, 6, 2, 3, 1, 4}, 44);
  random_traffic(bench, rounds);
  reset_in_frame(bench);
  random_traffic(bench, 1);

  if (bench.len_err_seen != bench.len_err_expected) {
    bench.error("len_err pulses " + std::to_string(bench.len_err_seen) + ", expected " +
                std::to_string(bench.len_err_expected));
  }
  if (bench.done_seen != bench.frames_checked) {
    bench.error("frame_done pulses " + std::to_string(bench.done_seen) + ", expected " +
                std::to_string(bench.frames_checked));
  }
  printf("frames checked %d, length errors %d, clocks %llu, rates %.2f, %.2f, %.2f and %.2f\n",
         bench.frames_checked, bench.len_err_seen, (unsigned long long)bench.cycle, rate1, rate3,
         rate_cycle1, rate_mixed);
  if (bench.errors == 0 && bench.frames_checked > 0) {
    printf("TEST encoder_smoke: PASS\n");
    return 0;
  }
  printf("TEST encoder_smoke: FAIL %d errors\n", bench.errors);
  return 1;
}
