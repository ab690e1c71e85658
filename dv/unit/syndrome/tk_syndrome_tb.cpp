// =============================================================================
// tk_syndrome_tb.cpp : random frames against a direct syndrome model
// =============================================================================
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtk_syndrome_tb.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Field arithmetic, x^8 + x^4 + x^3 + x^2 + 1
// -----------------------------------------------------------------------------
constexpr int kFieldPoly = 0x11d;
constexpr int kLanes = 16;
constexpr int kMaxRows = 8;
constexpr int kMaxParity = 32;
constexpr int kSlots = 8;

uint8_t exp_table[512];
int log_table[256];

void build_field() {
  int value = 1;
  for (int e = 0; e < 255; e++) {
    exp_table[e] = static_cast<uint8_t>(value);
    exp_table[e + 255] = static_cast<uint8_t>(value);
    log_table[value] = e;
    value <<= 1;
    if (value & 0x100) value ^= kFieldPoly;
  }
}

uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return exp_table[log_table[a] + log_table[b]];
}

uint8_t alpha_pow(long e) { return exp_table[e % 255]; }

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
enum Verdict { kOk = 0, kShort = 1, kLong = 2, kProfile = 3 };

struct Frame {
  int slot = 0;
  int seq = 0;
  int profile = 0;
  int rows = 1;
  int length = 32;
  int cap = 0;
  int dims[kMaxRows] = {};
  Verdict verdict = kOk;
  int beats = 0;       // beats of the profile
  int beats_sent = 0;  // beats the ingress forwards
  std::vector<std::vector<uint8_t>> symbols;  // [row][column]
  std::vector<std::array<uint8_t, kMaxParity>> syndromes;
  bool fast = false;
  int rows_written = 0;
  int reads_left = 0;
  long last_beat_cycle = -1;
};

// Direct evaluation S_i = y(alpha^(K + i)), never from the design
void reference_syndromes(Frame& f) {
  f.syndromes.assign(f.rows, {});
  f.fast = true;
  for (int r = 0; r < f.rows; r++) {
    int k = f.dims[r];
    for (int i = 0; i < f.length - k; i++) {
      uint8_t sum = 0;
      for (int c = 0; c < f.length; c++) {
        sum ^= gf_mul(f.symbols[r][c], alpha_pow(static_cast<long>(k + i) * c));
      }
      f.syndromes[r][i] = sum;
      if (sum != 0) f.fast = false;
    }
  }
}

// Codeword of the row code with zeros alpha^K .. alpha^(N-1)
std::vector<uint8_t> make_codeword(std::mt19937& rng, int length, int dim) {
  std::vector<uint8_t> gen{1};
  for (int j = dim; j < length; j++) {
    std::vector<uint8_t> next(gen.size() + 1, 0);
    uint8_t root = alpha_pow(j);
    for (size_t t = 0; t < gen.size(); t++) {
      next[t + 1] ^= gen[t];
      next[t] ^= gf_mul(gen[t], root);
    }
    gen = next;
  }
  std::vector<uint8_t> code(length, 0);
  for (int t = 0; t < dim; t++) {
    uint8_t m = static_cast<uint8_t>(rng() & 0xff);
    for (size_t g = 0; g < gen.size(); g++) {
      code[t + g] ^= gf_mul(m, gen[g]);
    }
  }
  return code;
}

// -----------------------------------------------------------------------------
// Harness access
// -----------------------------------------------------------------------------
void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint8_t word_symbol(const uint32_t* words, int index) {
  return static_cast<uint8_t>((words[index / 4] >> (8 * (index % 4))) & 0xff);
}

struct Readback {
  Frame* frame;
  int row;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtk_syndrome_tb> top;
  std::mt19937 rng;
  long cycle = 0;
  std::string failure;

  // Driver
  std::deque<std::unique_ptr<Frame>> frames;  // started, descriptor not seen
  std::vector<std::unique_ptr<Frame>> retired;
  Frame* sending = nullptr;
  int beat_index = 0;
  int close_delay = 0;
  int seq = 0;
  bool slot_busy[kSlots] = {};
  int frames_started = 0;
  int frames_done = 0;

  // Checker
  std::deque<Readback> reads;
  Readback load_request = {};
  Readback eval_request = {};
  bool load_pending = false;
  bool eval_pending = false;
  std::deque<Readback> load_expect;
  std::deque<Readback> eval_expect;
  long stalls = 0;
  int max_latency[kMaxRows + 1] = {};

  // Knobs
  bool check_latency = true;
  int desc_ready_pct = 100;
  int read_pct = 100;
  int gap_pct = 0;
  int beat_gap_pct = 0;

  explicit Bench(uint32_t seed) : context(new VerilatedContext), rng(seed) {
    context->fatalOnError(false);
    top.reset(new Vtk_syndrome_tb{context.get()});
  }

  int random(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(int pct) { return random(0, 99) < pct; }

  void fail(const std::string& why) {
    if (failure.empty()) failure = why;
  }

  void idle_inputs() {
    top->beat_valid_i = 0;
    top->beat_first_i = 0;
    top->close_valid_i = 0;
    top->load_req_valid_i = 0;
    top->eval_req_valid_i = 0;
  }

  void reset() {
    idle_inputs();
    top->desc_ready_i = 0;
    top->clk_i = 0;
    top->rst_ni = 0;
    top->eval();
    for (int i = 0; i < 4; i++) {
      top->clk_i = 1;
      top->eval();
      top->clk_i = 0;
      top->eval();
    }
    top->rst_ni = 1;
    top->eval();
  }

  void drive_desc(const Frame& f) {
    top->frame_slot_i = f.slot;
    top->frame_seq_i = f.seq;
    top->frame_profile_i = f.profile;
    top->frame_rows_i = f.rows;
    top->frame_length_i = f.length;
    top->frame_cap_i = f.cap;
    uint64_t dims = 0;
    for (int r = 0; r < kMaxRows; r++) dims |= static_cast<uint64_t>(f.dims[r]) << (8 * r);
    top->frame_dims_i = dims;
    top->beat_verdict_i = kOk;
    top->close_verdict_i = f.verdict;
  }

  // Beat b in the ingress lane order: symbol s = (N-1-c)*l + r
  void drive_beat(const Frame& f, int b) {
    uint32_t data[4] = {};
    uint32_t cols[4] = {};
    uint64_t rows = 0;
    uint32_t valid = 0;
    for (int k = 0; k < kLanes; k++) {
      int s = 16 * b + k;
      int sym;
      int row;
      int col;
      if (s < f.rows * f.length) {
        row = s % f.rows;
        col = f.length - 1 - s / f.rows;
        sym = f.symbols[row][col];
        valid |= 1u << k;
      } else {
        row = random(0, 7);
        col = random(0, 255);
        sym = random(0, 255);
      }
      set_bits(data, 8 * k, 8, sym);
      set_bits(cols, 8 * k, 8, col);
      rows |= static_cast<uint64_t>(row) << (3 * k);
    }
    for (int w = 0; w < 4; w++) {
      top->beat_data_i[w] = data[w];
      top->lane_col_i[w] = cols[w];
    }
    top->lane_row_i = rows;
    top->lane_valid_i = valid;
    top->beat_flags_i = random(0, 0xffff);
    top->beat_valid_i = 1;
    top->beat_first_i = (b == 0);
  }

  std::unique_ptr<Frame> new_frame(int rows, int length, Verdict verdict) {
    std::unique_ptr<Frame> f(new Frame);
    f->rows = rows;
    f->length = length;
    f->verdict = verdict;
    f->seq = seq++ & 0xffff;
    f->profile = random(0, 15);
    int max_parity = std::min(kMaxParity, length - 1);
    for (int r = 0; r < kMaxRows; r++) {
      f->dims[r] = length - random(1, max_parity);
    }
    f->cap = random(0, 63);
    f->beats = (rows * length + 15) / 16;
    f->beats_sent = f->beats;
    if (verdict == kShort) f->beats_sent = random(1, f->beats - 1);
    if (verdict == kProfile) f->beats_sent = 0;
    f->symbols.assign(rows, std::vector<uint8_t>(length, 0));
    int mode = random(0, 9);
    for (int r = 0; r < rows; r++) {
      if (mode < 3) {
        for (int c = 0; c < length; c++) f->symbols[r][c] = random(0, 255);
      } else if (mode < 9) {
        f->symbols[r] = make_codeword(rng, length, f->dims[r]);
        int errors = (mode < 6) ? random(0, 3) : 0;
        for (int e = 0; e < errors; e++) f->symbols[r][random(0, length - 1)] ^= random(1, 255);
      }
    }
    reference_syndromes(*f);
    if (mode >= 6 && !f->fast) fail("reference model does not zero a codeword");
    return f;
  }

  bool free_slot(int* slot) {
    std::vector<int> free;
    for (int s = 0; s < kSlots; s++) {
      if (!slot_busy[s]) free.push_back(s);
    }
    if (free.empty()) return false;
    *slot = free[random(0, static_cast<int>(free.size()) - 1)];
    return true;
  }

  // ---------------------------------------------------------------------------
  // One clock
  // ---------------------------------------------------------------------------
  // next_frame supplies a frame when the driver is idle, or null
  template <typename NextFrame>
  void step(NextFrame next_frame) {
    idle_inputs();
    top->desc_ready_i = chance(desc_ready_pct);

    // Readback requests, held until taken
    if (!load_pending && !reads.empty() && chance(read_pct / 2)) {
      load_request = reads.front();
      reads.pop_front();
      load_pending = true;
    }
    if (!eval_pending && !reads.empty() && chance(read_pct / 2)) {
      eval_request = reads.front();
      reads.pop_front();
      eval_pending = true;
    }
    if (load_pending) {
      top->load_req_valid_i = 1;
      top->load_req_slot_i = load_request.frame->slot;
      top->load_req_row_i = load_request.row;
    }
    if (eval_pending) {
      top->eval_req_valid_i = 1;
      top->eval_req_slot_i = eval_request.frame->slot;
      top->eval_req_row_i = eval_request.row;
    }
    top->eval();

    // Ingress
    if (sending == nullptr) {
      int slot;
      if (!chance(gap_pct) && free_slot(&slot)) {
        if (!top->start_ready_o) {
          stalls++;
        } else {
          std::unique_ptr<Frame> f = next_frame();
          if (f) {
            f->slot = slot;
            slot_busy[slot] = true;
            sending = f.get();
            beat_index = 0;
            close_delay = random(1, 3);
            frames.push_back(std::move(f));
            frames_started++;
          }
        }
      }
    }
    if (sending != nullptr) {
      Frame& f = *sending;
      drive_desc(f);
      if (beat_index < f.beats_sent) {
        if (beat_index == 0 || !chance(beat_gap_pct)) {
          drive_beat(f, beat_index);
          beat_index++;
          f.last_beat_cycle = cycle;
          bool with_close = (f.verdict == kOk || f.verdict == kShort) && beat_index == f.beats_sent;
          if (with_close) {
            top->close_valid_i = 1;
            sending = nullptr;
          }
        }
      } else if (f.verdict == kProfile || --close_delay <= 0) {
        top->close_valid_i = 1;
        f.last_beat_cycle = cycle;
        sending = nullptr;
      }
    }
    top->eval();

    check_outputs();

    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
    if (context->gotError()) fail("assertion failed");
    cycle++;
  }

  void check_outputs() {
    // Syndrome writes
    if (top->wr_valid_o) {
      Frame* f = frames.empty() ? nullptr : frames.front().get();
      if (f == nullptr || f->verdict != kOk || sending == f) {
        fail("write without a closed good frame");
      } else if (top->wr_slot_o != f->slot || top->wr_row_o != f->rows_written ||
                 f->rows_written >= f->rows) {
        fail("write to the wrong slot or row");
      } else {
        for (int i = 0; i < kMaxParity; i++) {
          if (word_symbol(top->wr_word_o.data(), i) != f->syndromes[f->rows_written][i]) {
            char text[128];
            std::snprintf(text, sizeof text, "syndrome mismatch seq %d row %d index %d (l=%d N=%d)",
                          f->seq, f->rows_written, i, f->rows, f->length);
            fail(text);
            break;
          }
        }
        f->rows_written++;
      }
    }

    // Descriptors
    if (top->desc_valid_o && top->desc_ready_i) {
      if (frames.empty() || frames.front().get() == sending) {
        fail("descriptor without a closed frame");
      } else {
        std::unique_ptr<Frame> f = std::move(frames.front());
        frames.pop_front();
        uint64_t dims = 0;
        for (int r = 0; r < kMaxRows; r++) dims |= static_cast<uint64_t>(f->dims[r]) << (8 * r);
        if (top->desc_seq_o != f->seq) fail("descriptor out of order");
        if (top->desc_slot_o != f->slot || top->desc_verdict_o != f->verdict ||
            top->desc_profile_o != f->profile || top->desc_rows_o != f->rows ||
            top->desc_length_o != f->length || top->desc_cap_o != f->cap ||
            top->desc_dims_o != dims) {
          fail("descriptor fields changed");
        }
        if (top->desc_overflow_o || top->desc_erasures_o || top->desc_erased_o) {
          fail("erasure fields not zero");
        }
        bool fast = (f->verdict == kOk) && f->fast;
        if (top->desc_fast_o != fast) fail("fast flag wrong");
        if (f->verdict == kOk && f->rows_written != f->rows) fail("descriptor before its writes");
        if (f->verdict == kOk && check_latency) {
          int latency = static_cast<int>(cycle - f->last_beat_cycle);
          int budget = (f->rows == 1) ? 4 : 16;
          if (latency > max_latency[f->rows]) max_latency[f->rows] = latency;
          if (latency > budget) fail("descriptor later than the budget");
        }
        frames_done++;
        if (f->verdict == kOk) {
          f->reads_left = f->rows;
          for (int r = 0; r < f->rows; r++) reads.push_back({f.get(), r});
        } else {
          slot_busy[f->slot] = false;
        }
        retired.push_back(std::move(f));
      }
    }

    // Readback
    if (top->load_req_valid_i && top->load_req_ready_o) {
      load_expect.push_back(load_request);
      load_pending = false;
    }
    if (top->eval_req_valid_i && top->eval_req_ready_o) {
      eval_expect.push_back(eval_request);
      eval_pending = false;
    }
    if (top->load_rsp_valid_o) check_response(&load_expect, top->load_rsp_word_o.data(), "load");
    if (top->eval_rsp_valid_o) check_response(&eval_expect, top->eval_rsp_word_o.data(), "eval");
  }

  void check_response(std::deque<Readback>* expect, const uint32_t* word, const char* port) {
    if (expect->empty()) {
      fail(std::string("unexpected ") + port + " response");
      return;
    }
    Readback rb = expect->front();
    expect->pop_front();
    for (int i = 0; i < kMaxParity; i++) {
      if (word_symbol(word, i) != rb.frame->syndromes[rb.row][i]) {
        fail(std::string(port) + " readback mismatch");
        break;
      }
    }
    if (--rb.frame->reads_left == 0) slot_busy[rb.frame->slot] = false;
  }

  bool drained() const {
    return sending == nullptr && frames.empty() && reads.empty() && !load_pending &&
           !eval_pending && load_expect.empty() && eval_expect.empty();
  }

  template <typename NextFrame>
  void run(NextFrame next_frame, int count, long limit) {
    int target = frames_started + count;
    long stop = cycle + limit;
    while (failure.empty() && cycle < stop) {
      bool more = frames_started < target;
      step([&]() -> std::unique_ptr<Frame> { return more ? next_frame() : nullptr; });
      if (!more && drained()) return;
    }
    if (failure.empty()) fail("frames did not complete");
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int frames = 3000;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoul(argv[i] + 7, nullptr, 0);
    if (std::strncmp(argv[i], "--frames=", 9) == 0) frames = std::atoi(argv[i] + 9);
  }
  build_field();
  Bench bench(seed);
  bench.context->commandArgs(argc, argv);
  bench.reset();

  // Back-to-back good frames at every depth, no backpressure
  const int lengths[] = {32, 250, 255, 33, 47, 100, 161};
  for (int rows = 1; rows <= kMaxRows && bench.failure.empty(); rows++) {
    for (int length : lengths) {
      bench.run([&]() { return bench.new_frame(rows, length, kOk); }, 6, 20000);
      if (!bench.failure.empty()) break;
    }
  }
  // Same depth, random lengths, still back to back
  for (int rows = 1; rows <= kMaxRows && bench.failure.empty(); rows++) {
    bench.run([&]() { return bench.new_frame(rows, bench.random(32, 255), kOk); }, 20, 40000);
  }
  long strict_stalls = bench.stalls;
  if (bench.failure.empty() && strict_stalls != 0) bench.fail("start_ready low with room");

  // Random profiles, verdicts, gaps and backpressure. A frame that follows a
  // deeper one waits for its writes, so the latency budget is checked above only.
  bench.check_latency = false;
  bench.desc_ready_pct = 70;
  bench.read_pct = 60;
  bench.gap_pct = 20;
  bench.beat_gap_pct = 5;
  const int depths[] = {1, 2, 3, 4, 5, 6, 7, 8, 3, 5, 7};
  auto random_frame = [&]() {
    int rows = depths[bench.random(0, 10)];
    int pick = bench.random(0, 5);
    int length = pick == 0 ? 250 : pick == 1 ? 32 : pick == 2 ? 255 : bench.random(32, 255);
    int v = bench.random(0, 19);
    Verdict verdict = v < 16 ? kOk : v == 16 ? kShort : v == 17 ? kLong : kProfile;
    return bench.new_frame(rows, length, verdict);
  };
  if (bench.failure.empty()) bench.run(random_frame, frames, 400L * frames + 10000);

  // Tight back-to-back random frames without backpressure. Mixed depths can
  // fill both accumulator sets, so start_ready may drop here.
  bench.desc_ready_pct = 100;
  bench.read_pct = 100;
  bench.gap_pct = 0;
  bench.beat_gap_pct = 0;
  if (bench.failure.empty()) bench.run(random_frame, frames / 3, 400L * frames + 10000);

  for (int rows = 1; rows <= kMaxRows; rows++) {
    std::printf("rows %d: max descriptor latency %d clocks\n", rows, bench.max_latency[rows]);
  }
  std::printf("frames %d, cycles %ld, stalls %ld at one depth, %ld at mixed depths\n",
              bench.frames_done, bench.cycle, strict_stalls, bench.stalls - strict_stalls);
  bench.top->final();
  if (!bench.failure.empty()) {
    std::printf("TEST syndrome: FAIL %s\n", bench.failure.c_str());
    return 1;
  }
  std::printf("TEST syndrome: PASS\n");
  return 0;
}
