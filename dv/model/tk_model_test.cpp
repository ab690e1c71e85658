// =============================================================================
// tk_model_test.cpp : self-tests of the reference model
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <functional>
#include <random>
#include <string>

#include "tk_frame_file.h"
#include "tk_model.h"

namespace {

using Rows = std::vector<std::vector<uint8_t>>;

int g_failures = 0;
std::string g_first_failure;

void fail(const std::string& what) {
  if (g_failures < 20) std::printf("error: %s\n", what.c_str());
  if (g_failures == 0) g_first_failure = what;
  g_failures++;
}

#define CHECK(cond, what)  \
  do {                     \
    if (!(cond)) fail(what); \
  } while (0)

std::mt19937_64 rng(12345);

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
uint8_t any_symbol() { return static_cast<uint8_t>(uniform(0, 255)); }
uint8_t nonzero_symbol() { return static_cast<uint8_t>(uniform(1, 255)); }

std::vector<int> distinct_columns(int count, int lo, int hi) {
  std::vector<int> all;
  for (int c = lo; c <= hi; c++) all.push_back(c);
  std::shuffle(all.begin(), all.end(), rng);
  all.resize(count);
  std::sort(all.rbegin(), all.rend());
  return all;
}

// Syndromes of a sparse error at the given columns
std::vector<uint8_t> error_syndromes(const std::vector<int>& cols, const std::vector<uint8_t>& vals,
                                     int K, int len) {
  std::vector<uint8_t> syn(len, 0);
  for (int i = 0; i < len; i++) {
    for (size_t j = 0; j < cols.size(); j++) {
      syn[i] ^= tkm::gf_mul(vals[j], tkm::gf_alpha_pow(cols[j] * (K + i)));
    }
  }
  return syn;
}

// =============================================================================
// Field
// =============================================================================
void test_field() {
  for (int a = 0; a < 256; a++) {
    for (int b = 0; b < 256; b++) {
      unsigned p = 0;
      for (int i = 0; i < 8; i++) {
        if (b & (1 << i)) p ^= static_cast<unsigned>(a) << i;
      }
      for (int i = 14; i >= 8; i--) {
        if (p & (1u << i)) p ^= 0x11du << (i - 8);
      }
      CHECK(tkm::gf_mul(a, b) == p, "gf_mul");
    }
    if (a) CHECK(tkm::gf_mul(a, tkm::gf_inv(a)) == 1, "gf_inv");
  }
  CHECK(tkm::gf_alpha_pow(1) == 2 && tkm::gf_alpha_pow(255) == 1 && tkm::gf_alpha_pow(-1) == 0x8e,
        "gf_alpha_pow");
}

std::string hex_seqs(const Rows& seqs);

// =============================================================================
// Synthesis against the exhaustive solver
// =============================================================================
int g_synth_cases = 0;

void check_synthesis(const Rows& seqs, const std::string& label) {
  g_synth_cases++;
  tkm::SynthResult res = tkm::synthesize(seqs);
  std::vector<uint8_t> exact_lambda;
  const int exact = tkm::shortest_lfsr_exhaustive(seqs, &exact_lambda);
  CHECK(!res.capacity, label + ": capacity");
  CHECK(tkm::generates(res.lambda, res.L, seqs), label + ": lambda does not generate");
  CHECK(tkm::generates(exact_lambda, exact, seqs), label + ": exhaustive lambda does not generate");
  if (res.L != exact) {
    fail(label + ": L " + std::to_string(res.L) + " exhaustive " + std::to_string(exact));
  }
  if (res.ambiguous != (tkm::stacked_rank(seqs, res.L) < res.L)) {
    fail(label + ": uniqueness rule disagrees with the rank, sequences " + hex_seqs(seqs));
  }

  // Every row order within a time step for up to 5 rows, a sample above
  std::vector<int> order(seqs.size());
  for (size_t r = 0; r < order.size(); r++) order[r] = static_cast<int>(r);
  if (order.size() <= 5) {
    while (std::next_permutation(order.begin(), order.end())) {
      tkm::SynthResult other = tkm::synthesize_order(seqs, order);
      CHECK(other.L == exact && tkm::generates(other.lambda, other.L, seqs),
            label + ": row order changes the result");
      CHECK(other.ambiguous == res.ambiguous, label + ": row order changes the ambiguous flag");
    }
  } else {
    for (int k = 0; k < 6; k++) {
      std::shuffle(order.begin(), order.end(), rng);
      tkm::SynthResult other = tkm::synthesize_order(seqs, order);
      CHECK(other.L == exact && tkm::generates(other.lambda, other.L, seqs),
            label + ": row order changes the result");
    }
  }
}

void test_synthesis() {
  // Random symbols, equal and unequal lengths
  for (int iter = 0; iter < 300; iter++) {
    const int l = uniform(1, 8);
    const bool equal = iter % 2 == 0;
    const int common = uniform(0, 32);
    Rows seqs(l);
    for (auto& s : seqs) {
      s.resize(equal ? common : uniform(0, 32));
      for (auto& v : s) v = any_symbol();
    }
    check_synthesis(seqs, "random " + std::to_string(iter));
  }

  // Error-pattern syndromes, shared columns, unequal parity
  for (int iter = 0; iter < 600; iter++) {
    const int l = uniform(1, 8);
    const int n = uniform(32, 255);
    std::vector<int> dims(l);
    int max_parity = 0;
    for (int r = 0; r < l; r++) {
      dims[r] = n - uniform(1, std::min(32, n - 1));
      max_parity = std::max(max_parity, n - dims[r]);
    }
    const int t = uniform(1, std::min(n, 34));
    std::vector<int> cols = distinct_columns(t, 0, n - 1);
    Rows seqs(l);
    for (int r = 0; r < l; r++) {
      std::vector<uint8_t> vals(t);
      const int mode = uniform(0, 3);
      for (int j = 0; j < t; j++) {
        vals[j] = mode == 0 ? 0 : (mode == 1 && j % 2) ? 0 : nonzero_symbol();
      }
      seqs[r] = error_syndromes(cols, vals, dims[r], n - dims[r]);
    }
    check_synthesis(seqs, "errors " + std::to_string(iter));
  }

  // Zero-length rows, single-error sequences, sparse sequences
  for (int iter = 0; iter < 200; iter++) {
    const int l = uniform(2, 8);
    Rows seqs(l);
    for (int r = 0; r < l; r++) {
      const int kind = uniform(0, 3);
      const int len = kind == 0 ? 0 : uniform(1, 32);
      seqs[r].resize(len);
      if (kind == 1) {
        const uint8_t x = nonzero_symbol();
        uint8_t v = nonzero_symbol();
        for (auto& s : seqs[r]) {
          s = v;
          v = tkm::gf_mul(v, x);
        }
      } else if (kind == 2) {
        for (auto& s : seqs[r]) s = uniform(0, 5) == 0 ? nonzero_symbol() : 0;
      } else if (kind == 3) {
        for (auto& s : seqs[r]) s = any_symbol();
      }
    }
    check_synthesis(seqs, "structured " + std::to_string(iter));
  }

  // Capacity needs a sequence longer than 32
  Rows long_seq(1, std::vector<uint8_t>(40, 0));
  long_seq[0][39] = 1;
  tkm::SynthResult cap = tkm::synthesize(long_seq);
  CHECK(cap.capacity && cap.L == tkm::kCapacityLen, "capacity flag");
}

// =============================================================================
// Uniqueness rule against the rank of the stacked equations
// =============================================================================
int g_unique_cases = 0;
int g_ambiguous_cases = 0;

std::string hex_seqs(const Rows& seqs) {
  std::string s;
  char buf[4];
  for (size_t r = 0; r < seqs.size(); r++) {
    s += r ? " | " : "";
    for (uint8_t v : seqs[r]) {
      std::snprintf(buf, sizeof buf, "%02x", v);
      s += buf;
    }
  }
  return s;
}

// Disagreements are reported with the sequences, never resolved here
void check_uniqueness(const Rows& seqs, const std::string& label, int expect = -1) {
  tkm::SynthResult res = tkm::synthesize(seqs);
  if (res.capacity) return;
  const int rank = tkm::stacked_rank(seqs, res.L);
  const bool unique = rank == res.L;
  res.ambiguous ? g_ambiguous_cases++ : g_unique_cases++;
  if (res.ambiguous == unique) {
    fail(label + ": uniqueness counterexample, rule says " +
         (res.ambiguous ? "ambiguous" : "unique") + ", L " + std::to_string(res.L) + ", rank " +
         std::to_string(rank) + ", sequences " + hex_seqs(seqs));
  }
  if (expect >= 0 && res.ambiguous != (expect == 1)) {
    fail(label + ": ambiguous " + std::to_string(res.ambiguous) + " want " + std::to_string(expect));
  }
  if (!tkm::generates(res.lambda, res.L, seqs)) fail(label + ": lambda does not generate");

  // A unique pair always passes the equation count
  int equations = 0;
  for (const auto& q : seqs) equations += std::max(0, static_cast<int>(q.size()) - res.L);
  if (unique && equations < res.L) fail(label + ": unique pair with too few equations");
}

Rows random_lengths(int l, int max_len) {
  Rows seqs(l);
  for (auto& q : seqs) q.resize(uniform(0, max_len));
  return seqs;
}

void test_uniqueness() {
  const int total = 100000;
  for (int iter = 0; iter < total; iter++) {
    const int kind = iter % 8;
    const int l = uniform(1, 8);
    Rows seqs;
    if (kind == 0) {
      // Random symbols
      seqs = random_lengths(l, 32);
      for (auto& q : seqs) {
        for (auto& v : q) v = any_symbol();
      }
    } else if (kind == 1) {
      // Small lengths
      seqs = random_lengths(l, 4);
      for (auto& q : seqs) {
        for (auto& v : q) v = uniform(0, 2) ? any_symbol() : 0;
      }
    } else if (kind == 2 || kind == 3) {
      // Proportional rows, whole or truncated, among other rows
      std::vector<uint8_t> base(uniform(1, 32));
      const int t = uniform(1, 16);
      std::vector<int> cols = distinct_columns(t, 0, 254);
      std::vector<uint8_t> vals(t);
      for (auto& v : vals) v = nonzero_symbol();
      const int K = uniform(1, 200);
      base = error_syndromes(cols, vals, K, static_cast<int>(base.size()));
      seqs.resize(l);
      for (auto& q : seqs) {
        const uint8_t f = nonzero_symbol();
        const int len = kind == 2 ? static_cast<int>(base.size())
                                  : uniform(0, static_cast<int>(base.size()));
        if (uniform(0, 4) == 0) {
          q.resize(uniform(0, 32));
          for (auto& v : q) v = any_symbol();
          continue;
        }
        for (int i = 0; i < len; i++) q.push_back(tkm::gf_mul(f, base[i]));
      }
    } else if (kind == 4 || kind == 5) {
      // Error syndromes, shared columns, rows shorter than L
      const int t = uniform(1, 20);
      std::vector<int> cols = distinct_columns(t, 0, 254);
      const int K = uniform(1, 200);
      seqs.resize(l);
      for (auto& q : seqs) {
        std::vector<uint8_t> vals(t);
        const int mode = uniform(0, 3);
        for (auto& v : vals) v = mode == 0 ? 0 : (mode == 1 && uniform(0, 1)) ? 0 : nonzero_symbol();
        const int len = kind == 4 ? uniform(0, 32) : uniform(0, std::min(32, t + 2));
        q = error_syndromes(cols, vals, K, len);
      }
    } else if (kind == 6) {
      // Two symbols only
      seqs = random_lengths(l, 12);
      const uint8_t a = nonzero_symbol();
      for (auto& q : seqs) {
        for (auto& v : q) v = uniform(0, 1) ? a : 0;
      }
    } else {
      // Geometric rows with few ratios
      seqs = random_lengths(l, 32);
      const uint8_t x0 = nonzero_symbol();
      const uint8_t x1 = nonzero_symbol();
      for (auto& q : seqs) {
        uint8_t v = nonzero_symbol();
        const uint8_t x = uniform(0, 1) ? x0 : x1;
        for (auto& e : q) {
          e = v;
          v = tkm::gf_mul(v, x);
        }
      }
    }
    check_uniqueness(seqs, "uniqueness " + std::to_string(iter));
  }

  // Design review case: l = 2, N-K = 3, two columns, row 1 a multiple of row 0
  for (int iter = 0; iter < 50; iter++) {
    std::vector<int> cols = distinct_columns(2, 0, 254);
    std::vector<uint8_t> vals = {nonzero_symbol(), nonzero_symbol()};
    const uint8_t f = nonzero_symbol();
    Rows seqs(2);
    seqs[0] = error_syndromes(cols, vals, 252, 3);
    seqs[1] = error_syndromes(cols, {tkm::gf_mul(f, vals[0]), tkm::gf_mul(f, vals[1])}, 252, 3);
    check_uniqueness(seqs, "design review proportional " + std::to_string(iter), 1);
  }
}

// =============================================================================
// Encoder, syndromes and error values
// =============================================================================
void test_code() {
  for (int iter = 0; iter < 200; iter++) {
    const int n = uniform(32, 255);
    const int k = n - uniform(1, std::min(32, n - 1));
    std::vector<uint8_t> info(k);
    for (auto& v : info) v = any_symbol();
    std::vector<uint8_t> row = tkm::encode(info, n, k);
    bool zero = true;
    for (uint8_t s : tkm::syndromes(row, k)) zero = zero && s == 0;
    CHECK(zero, "encode: nonzero syndromes");
    for (int i = 0; i < k; i++) CHECK(row[n - 1 - i] == info[i], "encode: not systematic");

    // Forney on the true locator
    const int t = uniform(1, (n - k));
    std::vector<int> cols = distinct_columns(t, 0, n - 1);
    std::vector<uint8_t> vals(t);
    for (auto& v : vals) v = nonzero_symbol();
    std::vector<uint8_t> rx = row;
    for (int j = 0; j < t; j++) rx[cols[j]] ^= vals[j];
    std::vector<uint8_t> syn = tkm::syndromes(rx, k);
    CHECK(syn == error_syndromes(cols, vals, k, n - k), "syndromes of an error");
    std::vector<uint8_t> lambda(1, 1);
    for (int c : cols) {
      std::vector<uint8_t> next(lambda.size() + 1, 0);
      for (size_t i = 0; i < lambda.size(); i++) {
        next[i] ^= lambda[i];
        next[i + 1] ^= tkm::gf_mul(lambda[i], tkm::gf_alpha_pow(c));
      }
      lambda = next;
    }
    CHECK(tkm::error_values(syn, k, lambda, cols) == vals, "error_values");
  }
}

// =============================================================================
// Profiles
// =============================================================================
tkm::Profile make_profile(int rows, int length, std::vector<int> dims, int cap, int policy = 0) {
  tkm::Profile p;
  p.rows = rows;
  p.length = length;
  p.cap = cap;
  p.policy = policy;
  for (int r = 0; r < rows; r++) p.dim[r] = dims.size() == 1 ? dims[0] : dims[r];
  return p;
}

void test_validate() {
  CHECK(tkm::validate(make_profile(8, 255, {223}, 28)) == 0, "validate good");
  CHECK(tkm::validate(make_profile(0, 255, {223}, 0)) == 1, "validate rows 0");
  tkm::Profile nine = make_profile(8, 255, {223}, 0);
  nine.rows = 9;
  CHECK(tkm::validate(nine) == 1, "validate rows 9");
  CHECK(tkm::validate(make_profile(1, 31, {20}, 1)) == 2, "validate length");
  CHECK(tkm::validate(make_profile(2, 64, {40, 0}, 1)) == 3, "validate K 0");
  CHECK(tkm::validate(make_profile(2, 64, {40, 64}, 1)) == 3, "validate K = N");
  CHECK(tkm::validate(make_profile(1, 64, {31}, 1)) == 4, "validate parity");
  CHECK(tkm::validate(make_profile(8, 255, {223}, 29)) == 5, "validate cap sum");
  CHECK(tkm::validate(make_profile(8, 255, {223, 223, 223, 223, 223, 223, 223, 240}, 16)) == 6,
        "validate cap max K");
  CHECK(tkm::validate(make_profile(1, 255, {223}, 16, 3)) == 7, "validate policy");
  tkm::Model m;
  CHECK(m.commit(3, make_profile(1, 31, {20}, 1)) == 2 && !m.committed(3), "refused commit");
  CHECK(m.commit(3, make_profile(1, 64, {40}, 12)) == 0 && m.committed(3), "accepted commit");
}

// =============================================================================
// Frames through the model
// =============================================================================
struct FrameCase {
  Rows code;
  Rows rx;
  std::vector<uint8_t> info_stream;
};

FrameCase make_frame(const tkm::Profile& p) {
  FrameCase fc;
  fc.code.resize(p.rows);
  for (int r = 0; r < p.rows; r++) {
    std::vector<uint8_t> info(p.dim[r]);
    for (auto& v : info) v = any_symbol();
    fc.code[r] = tkm::encode(info, p.length, p.dim[r]);
  }
  for (int c = p.length - 1; c >= 0; c--) {
    for (int r = 0; r < p.rows; r++) {
      if (c >= p.length - p.dim[r]) fc.info_stream.push_back(fc.code[r][c]);
    }
  }
  fc.rx = fc.code;
  return fc;
}

std::vector<uint8_t> unpack_info(const tkm::FrameOut& out, size_t count) {
  std::vector<uint8_t> v;
  for (const auto& b : out.beats) {
    for (int k = 0; k < tkm::kLanes; k++) v.push_back(b.data[k]);
  }
  if (v.size() >= count) {
    for (size_t i = count; i < v.size(); i++) {
      if (v[i]) return {};
    }
    v.resize(count);
  }
  return v;
}

// Runs one frame and checks outcome and, for successes, the data
tkm::Status run_frame(tkm::Model& m, int id, const FrameCase& fc, const std::string& label,
                      int want_outcome, int want_cause = -1) {
  const tkm::Profile& p = m.profile(id);
  const int seq = m.next_seq();
  tkm::FrameOut out = m.frame(tkm::to_beats(fc.rx, id));
  tkm::Status st = tkm::unpack_status(out.status);
  CHECK(st.seq == seq && st.profile == id, label + ": seq or profile");
  if (st.outcome != want_outcome) {
    fail(label + ": outcome " + std::to_string(st.outcome) + " want " +
         std::to_string(want_outcome) + " cause " + std::to_string(st.cause));
    return st;
  }
  if (want_cause >= 0) {
    CHECK(st.cause == want_cause, label + ": cause " + std::to_string(st.cause));
  }
  if (st.outcome == tkm::kOutClean || st.outcome == tkm::kOutCorrected) {
    CHECK(unpack_info(out, fc.info_stream.size()) == fc.info_stream, label + ": data");
    CHECK(!out.beats.empty() && out.beats.back().last, label + ": tlast");
    int changed = 0;
    for (int r = 0; r < p.rows; r++) {
      for (int c = 0; c < p.length; c++) changed += fc.rx[r][c] != fc.code[r][c];
    }
    CHECK(st.corrected == changed, label + ": corrected count");
  }
  return st;
}

void add_errors(FrameCase& fc, const std::vector<int>& cols, const std::vector<int>& rows) {
  for (int r : rows) {
    for (int c : cols) fc.rx[r][c] ^= nonzero_symbol();
  }
}

std::vector<int> all_rows(int l) {
  std::vector<int> v(l);
  for (int r = 0; r < l; r++) v[r] = r;
  return v;
}

void test_frames() {
  tkm::Model m;
  struct Setup {
    int id;
    tkm::Profile p;
  };
  std::vector<Setup> setups = {
      {0, make_profile(8, 255, {223}, 28)},
      {1, make_profile(4, 255, {223}, 25)},
      {2, make_profile(1, 255, {223}, 16)},
      {3, make_profile(3, 100, {80, 70, 90}, 10)},
      {4, make_profile(5, 37, {21}, 13)},
      {5, make_profile(2, 255, {223}, 21)},
      {6, make_profile(7, 200, {180, 170, 190, 175, 168, 185, 178}, 10)},
  };
  for (auto& s : setups) CHECK(m.commit(s.id, s.p) == 0, "commit setup " + std::to_string(s.id));

  for (auto& s : setups) {
    const tkm::Profile& p = s.p;
    int tg = 32;
    for (int r = 0; r < p.rows; r++) tg = std::min(tg, (p.length - p.dim[r]) / 2);
    const std::string tag = "profile " + std::to_string(s.id);

    for (int iter = 0; iter < 20; iter++) {
      // Clean
      FrameCase clean = make_frame(p);
      run_frame(m, s.id, clean, tag + " clean", tkm::kOutClean);

      // Up to t_g, in a random subset of rows
      FrameCase low = make_frame(p);
      const int t = uniform(1, tg);
      std::vector<int> rows = all_rows(p.rows);
      std::shuffle(rows.begin(), rows.end(), rng);
      rows.resize(uniform(1, p.rows));
      add_errors(low, distinct_columns(t, 0, p.length - 1), rows);
      tkm::Status st = run_frame(m, s.id, low, tag + " t<=tg", tkm::kOutCorrected);
      CHECK(st.t == t, tag + " t<=tg: T");

      // Collaborative range, every row hit
      if (p.cap > tg) {
        FrameCase high = make_frame(p);
        const int th = uniform(tg + 1, p.cap);
        add_errors(high, distinct_columns(th, 0, p.length - 1), all_rows(p.rows));
        tkm::Status sh = run_frame(m, s.id, high, tag + " tg<t<=cap", tkm::kOutCorrected);
        CHECK(sh.t == th, tag + " tg<t<=cap: T");
      }

      // Above the radius cap
      FrameCase over = make_frame(p);
      add_errors(over, distinct_columns(std::min(p.length, p.cap + 1 + uniform(0, 4)), 0,
                                        p.length - 1),
                 all_rows(p.rows));
      run_frame(m, s.id, over, tag + " t>cap", tkm::kOutFailed);
    }
  }

  // Proportional errors in two rows beyond t_g
  for (int iter = 0; iter < 50; iter++) {
    FrameCase fc = make_frame(setups[5].p);
    const int t = uniform(17, 21);
    std::vector<int> cols = distinct_columns(t, 0, 254);
    const uint8_t factor = nonzero_symbol();
    for (int c : cols) {
      const uint8_t v = nonzero_symbol();
      fc.rx[0][c] ^= v;
      fc.rx[1][c] ^= tkm::gf_mul(v, factor);
    }
    run_frame(m, 5, fc, "proportional", tkm::kOutFailed);
  }

  // A single error beyond a shortened N seen through a minimum-weight word:
  // an error at column b >= N plus N-K errors below N forms a codeword of the
  // length-255 code, so the frame looks like one error at b.
  for (int iter = 0; iter < 20; iter++) {
    const int n = 100;
    const int k = 90;
    const int extra = uniform(n, 254);
    tkm::Profile p = make_profile(1, n, {k}, 5);
    CHECK(m.commit(7, p) == 0, "commit beyond");
    FrameCase fc = make_frame(p);
    std::vector<int> inside = distinct_columns(n - k, 0, n - 1);
    // Solve sum_c v_c alpha^(j c) = alpha^(j extra) for j = K .. N-1
    Rows mat(n - k, std::vector<uint8_t>(n - k + 1));
    for (int j = 0; j < n - k; j++) {
      for (int i = 0; i < n - k; i++) mat[j][i] = tkm::gf_alpha_pow((k + j) * inside[i]);
      mat[j][n - k] = tkm::gf_alpha_pow((k + j) * extra);
    }
    for (int col = 0; col < n - k; col++) {
      int piv = col;
      while (mat[piv][col] == 0) piv++;
      std::swap(mat[piv], mat[col]);
      const uint8_t inv = tkm::gf_inv(mat[col][col]);
      for (auto& v : mat[col]) v = tkm::gf_mul(v, inv);
      for (int i = 0; i < n - k; i++) {
        if (i == col || !mat[i][col]) continue;
        const uint8_t f = mat[i][col];
        for (int q = 0; q <= n - k; q++) mat[i][q] ^= tkm::gf_mul(f, mat[col][q]);
      }
    }
    for (int i = 0; i < n - k; i++) fc.rx[0][inside[i]] ^= mat[i][n - k];
    tkm::Status st = run_frame(m, 7, fc, "beyond", tkm::kOutFailed, tkm::kCauseBeyond);
    CHECK(st.t == 1, "beyond: T");
  }

  // Ingress verdicts and sequence numbers
  FrameCase good = make_frame(setups[3].p);
  std::vector<tkm::InBeat> beats = tkm::to_beats(good.rx, 3);
  std::vector<tkm::InBeat> shortened(beats.begin(), beats.end() - 1);
  shortened.back().last = true;
  tkm::Status st = tkm::unpack_status(m.frame(shortened).status);
  CHECK(st.outcome == tkm::kOutShort && st.cause == 0 && st.t == 0, "short frame");
  std::vector<tkm::InBeat> longer = beats;
  longer.back().last = false;
  longer.push_back(beats.back());
  tkm::FrameOut lo = m.frame(longer);
  CHECK(tkm::unpack_status(lo.status).outcome == tkm::kOutLong && lo.beats.empty(), "long frame");
  std::vector<tkm::InBeat> unknown = tkm::to_beats(good.rx, 12);
  CHECK(tkm::unpack_status(m.frame(unknown).status).outcome == tkm::kOutProfile, "profile frame");
  m.reset();
  CHECK(tkm::unpack_status(m.frame(beats).status).outcome == tkm::kOutProfile, "reset drops profiles");
  CHECK(m.next_seq() == 1, "seq after reset");

  // Failure policies with erasure flags forwarded
  for (int policy = 0; policy < 3; policy++) {
    tkm::Profile p = make_profile(2, 64, {48}, 8, policy);
    m.commit(9, p);
    FrameCase fc = make_frame(p);
    add_errors(fc, distinct_columns(20, 0, 63), all_rows(2));
    Rows flags(2, std::vector<uint8_t>(64, 0));
    flags[1][63] = 1;
    flags[0][40] = 1;
    tkm::FrameOut out = m.frame(tkm::to_beats(fc.rx, 9, &flags));
    tkm::Status fs = tkm::unpack_status(out.status);
    CHECK(fs.outcome == tkm::kOutFailed && fs.corrected == 0, "policy: failed");
    if (policy == 2) {
      CHECK(out.beats.empty(), "policy drop");
      continue;
    }
    CHECK(out.beats.size() == 6, "policy beats");
    // Row 1 column 63 is stream symbol 1; row 0 column 40 is symbol 46
    CHECK(out.beats[0].flags == 0x2 && out.beats[2].flags == 0x4000, "policy flags");
    bool marks = true;
    for (const auto& b : out.beats) marks = marks && b.mark == (policy == 1);
    CHECK(marks, "policy mark");
    std::vector<uint8_t> raw;
    for (int c = 63; c >= 16; c--) {
      for (int r = 0; r < 2; r++) raw.push_back(fc.rx[r][c]);
    }
    CHECK(unpack_info(out, raw.size()) == raw, "policy raw data");
  }
}

// =============================================================================
// Erasures
// =============================================================================
struct ErasureRun {
  tkm::FrameOut out;
  tkm::Status st;
};

// Flags in the padding lanes of the last beat must be ignored, so every run sets some
ErasureRun run_flagged(tkm::Model& m, int id, const Rows& rx, const Rows& flags) {
  ErasureRun run;
  std::vector<tkm::InBeat> beats = tkm::to_beats(rx, id, &flags);
  const int used = static_cast<int>(rx.size() * rx[0].size()) % tkm::kLanes;
  if (used) beats.back().flags |= static_cast<uint16_t>(uniform(0, 0xffff) & (0xffff << used));
  run.out = m.frame(beats);
  run.st = tkm::unpack_status(run.out.status);
  return run;
}

// ERASE of a forwarded failed frame: the received flags of its information symbols
bool erase_bits_match(const tkm::FrameOut& out, const tkm::Profile& p, const Rows& flags) {
  int k = 0;
  for (int c = p.length - 1; c >= 0; c--) {
    for (int r = 0; r < p.rows; r++) {
      if (c < p.length - p.dim[r]) continue;
      if (k / tkm::kLanes >= static_cast<int>(out.beats.size())) return false;
      const bool bit = (out.beats[k / tkm::kLanes].flags >> (k % tkm::kLanes)) & 1;
      if (bit != (flags[r][c] != 0)) return false;
      k++;
    }
  }
  return true;
}

int changed_symbols(const Rows& a, const Rows& b) {
  int n = 0;
  for (size_t r = 0; r < a.size(); r++) {
    for (size_t c = 0; c < a[r].size(); c++) n += a[r][c] != b[r][c];
  }
  return n;
}

// Directed cases of the design review
void test_erasure_directed() {
  tkm::Model m;

  // Consistency: row 0 erases c, e, f and has an unflagged error at d, row 1
  // has one error at c. Lambda locates c alone and every check before
  // consistency passes.
  for (int iter = 0; iter < 40; iter++) {
    tkm::Profile p = make_profile(2, 100, {96}, 2);
    p.erasure_en = 1;
    CHECK(m.commit(1, p) == 0, "consistency profile");
    FrameCase fc = make_frame(p);
    std::vector<int> cols = distinct_columns(4, 0, 99);
    const int c = cols[0], d = cols[1], e = cols[2], f = cols[3];
    Rows flags(2, std::vector<uint8_t>(100, 0));
    flags[0][c] = flags[0][e] = flags[0][f] = 1;
    fc.rx[0][c] ^= nonzero_symbol();
    fc.rx[0][e] ^= any_symbol();
    fc.rx[0][d] ^= nonzero_symbol();
    fc.rx[1][c] ^= nonzero_symbol();
    ErasureRun run = run_flagged(m, 1, fc.rx, flags);
    CHECK(run.st.outcome == tkm::kOutFailed && run.st.cause == tkm::kCauseConsistent,
          "consistency case: outcome " + std::to_string(run.st.outcome) + " cause " +
              std::to_string(run.st.cause));
    CHECK(run.st.t == 1 && run.out.located == std::vector<int>{c}, "consistency case: locator");
    CHECK(run.st.erasures == 3, "consistency case: ERASURES");
    CHECK(erase_bits_match(run.out, p, flags), "consistency case: ERASE bits");
    // Every check before consistency passes on this locator
    tkm::SynthResult synth = tkm::synthesize(run.out.seqs);
    std::vector<int> located;
    CHECK(tkm::check_locator(p, synth, &located, &run.out.erased) == tkm::kCauseNone,
          "consistency case: earlier checks");
  }

  // Ambiguity: l = 2, N = 255, N-K = 3, two columns in both rows, row 1 a
  // multiple of row 0
  for (int iter = 0; iter < 40; iter++) {
    tkm::Profile p = make_profile(2, 255, {252}, 2);
    CHECK(m.commit(2, p) == 0, "ambiguous profile");
    FrameCase fc = make_frame(p);
    std::vector<int> cols = distinct_columns(2, 0, 254);
    const uint8_t factor = nonzero_symbol();
    for (int c : cols) {
      const uint8_t v = nonzero_symbol();
      fc.rx[0][c] ^= v;
      fc.rx[1][c] ^= tkm::gf_mul(factor, v);
    }
    ErasureRun run = run_flagged(m, 2, fc.rx, Rows(2, std::vector<uint8_t>(255, 0)));
    CHECK(run.st.outcome == tkm::kOutFailed && run.st.cause == tkm::kCauseAmbiguous &&
              run.st.t == 2 && run.out.ambiguous,
          "ambiguous case: outcome " + std::to_string(run.st.outcome) + " cause " +
              std::to_string(run.st.cause));
  }

  // Row 0 flags and corrupts columns 0 to 19, row 1 has unflagged errors at 0 to 13
  {
    tkm::Profile p = make_profile(2, 255, {223}, 21);
    p.erasure_en = 1;
    CHECK(m.commit(3, p) == 0, "errata profile");
    FrameCase fc = make_frame(p);
    Rows flags(2, std::vector<uint8_t>(255, 0));
    for (int c = 0; c < 20; c++) {
      flags[0][c] = 1;
      fc.rx[0][c] ^= nonzero_symbol();
    }
    for (int c = 0; c < 14; c++) fc.rx[1][c] ^= nonzero_symbol();
    ErasureRun run = run_flagged(m, 3, fc.rx, flags);
    CHECK(run.st.outcome == tkm::kOutCorrected && run.st.t == 14 && run.st.erasures == 20 &&
              run.st.corrected == 34,
          "errata case: outcome " + std::to_string(run.st.outcome) + " cause " +
              std::to_string(run.st.cause));
    CHECK(unpack_info(run.out, fc.info_stream.size()) == fc.info_stream, "errata case: data");
  }

  // Row 0 fully erased, row 1 with one error at one of row 0's erased
  // columns. An error elsewhere would be a 17th errata symbol of row 0.
  {
    tkm::Profile p = make_profile(2, 64, {48}, 8);
    p.erasure_en = 1;
    CHECK(m.commit(4, p) == 0, "erased row profile");
    FrameCase fc = make_frame(p);
    Rows flags(2, std::vector<uint8_t>(64, 0));
    std::vector<int> cols = distinct_columns(16, 0, 63);
    for (int c : cols) {
      flags[0][c] = 1;
      fc.rx[0][c] ^= any_symbol();
    }
    FrameCase outside = fc;
    fc.rx[1][cols[uniform(0, 15)]] ^= nonzero_symbol();
    ErasureRun run = run_flagged(m, 4, fc.rx, flags);
    CHECK(run.st.outcome == tkm::kOutCorrected && run.st.t == 1 && run.st.erasures == 16,
          "erased row case: outcome " + std::to_string(run.st.outcome) + " cause " +
              std::to_string(run.st.cause));
    CHECK(unpack_info(run.out, fc.info_stream.size()) == fc.info_stream, "erased row case: data");
    CHECK(run.st.corrected == changed_symbols(fc.rx, fc.code), "erased row case: corrected");
    int free_col;
    do {
      free_col = uniform(0, 63);
    } while (flags[0][free_col]);
    outside.rx[1][free_col] ^= nonzero_symbol();
    ErasureRun errata = run_flagged(m, 4, outside.rx, flags);
    CHECK(errata.st.outcome == tkm::kOutFailed && errata.st.cause == tkm::kCauseErrata &&
              errata.st.t == 1,
          "erased row case, error outside the erasures: cause " +
              std::to_string(errata.st.cause));

    // One more flag overflows row 0
    int extra;
    do {
      extra = uniform(0, 63);
    } while (flags[0][extra]);
    flags[0][extra] = 1;
    for (int policy = 0; policy < 3; policy++) {
      p.policy = policy;
      m.commit(4, p);
      ErasureRun over = run_flagged(m, 4, fc.rx, flags);
      CHECK(over.st.outcome == tkm::kOutFailed && over.st.cause == tkm::kCauseOverflow &&
                over.st.t == 0 && over.st.erasures == 16 && over.st.corrected == 0,
            "overflow: cause " + std::to_string(over.st.cause) + " ERASURES " +
                std::to_string(over.st.erasures));
      CHECK(over.out.beats.empty() == (policy == tkm::kPolicyDrop), "overflow: policy");
      if (policy != tkm::kPolicyDrop) {
        CHECK(erase_bits_match(over.out, p, flags), "overflow: ERASE bits");
      }
    }
  }
}

// A located column without a value where it is not erased fails the zero
// check, also when it is erased in every row
void test_erasure_zero() {
  for (int iter = 0; iter < 40; iter++) {
    tkm::Profile p = make_profile(3, 80, {60, 64, 56}, 5);
    p.erasure_en = 1;
    std::vector<int> cols = distinct_columns(3, 0, 79);
    const int extra = cols[1];
    Rows rows(3, std::vector<uint8_t>(80, 0));
    Rows flags(3, std::vector<uint8_t>(80, 0));
    const bool everywhere = iter % 2 == 0;
    for (int r = 0; r < 3; r++) {
      rows[r][cols[0]] = nonzero_symbol();
      rows[r][cols[2]] = nonzero_symbol();
      if (everywhere || r == 1) {
        flags[r][extra] = 1;
        rows[r][extra] = any_symbol();
      }
    }
    Rows syn(3);
    for (int r = 0; r < 3; r++) syn[r] = tkm::syndromes(rows[r], p.dim[r]);
    tkm::Decision dec;
    dec.synth.lambda = tkm::column_locator(cols);
    dec.synth.L = 3;
    dec.located = cols;
    dec.erased = tkm::capture_erasures(p, flags).cols;
    tkm::evaluate(p, syn, &dec);
    CHECK(dec.outcome == tkm::kOutFailed && dec.cause == tkm::kCauseZero,
          "zero check with erasures: cause " + std::to_string(dec.cause));

    // Without the extra column the same frame corrects
    tkm::Decision good;
    good.synth.lambda = tkm::column_locator({cols[0], cols[2]});
    good.synth.L = 2;
    good.located = {cols[0], cols[2]};
    good.erased = dec.erased;
    tkm::evaluate(p, syn, &good);
    CHECK(good.outcome == tkm::kOutCorrected, "zero check with erasures: true locator");
  }
}

// Random frames within the guarantee: shared error columns E, per-row
// erasures with 2|E| + e_r <= N-K_r and |E| <= cap
void test_erasure_random() {
  tkm::Model m;
  tkm::Model plain(0x11d, tkm::Build{false, true});
  int corrected = 0, ambiguous = 0;
  for (int iter = 0; iter < 400; iter++) {
    tkm::Profile p;
    p.rows = uniform(1, 8);
    p.length = uniform(32, 255);
    p.erasure_en = 1;
    p.policy = uniform(0, 2);
    int sum = 0, max_dim = 0, min_parity = 32;
    for (int r = 0; r < p.rows; r++) {
      p.dim[r] = p.length - uniform(2, std::min(32, p.length - 1));
      sum += p.length - p.dim[r];
      max_dim = std::max(max_dim, p.dim[r]);
      min_parity = std::min(min_parity, p.length - p.dim[r]);
    }
    p.cap = std::min(sum / (p.rows + 1), p.length - max_dim);
    CHECK(m.commit(5, p) == 0 && plain.commit(5, p) == 0, "random erasure profile");
    FrameCase fc = make_frame(p);
    const bool collaborative = iter % 2 == 1 && p.rows > 1;

    // Error columns, then erasures that leave enough for them
    const int t = collaborative ? uniform(1, std::max(1, p.cap))
                                : uniform(0, std::min(p.cap, min_parity / 2));
    std::vector<int> cols = distinct_columns(t, 0, p.length - 1);
    Rows flags(p.rows, std::vector<uint8_t>(p.length, 0));
    int flagged = 0;
    for (int r = 0; r < p.rows; r++) {
      const int parity = p.length - p.dim[r];
      const int room = collaborative ? parity - t : parity - 2 * t;
      const int e = room > 0 ? uniform(0, room) : 0;
      for (int c : distinct_columns(e, 0, p.length - 1)) {
        flags[r][c] = 1;
        fc.rx[r][c] ^= uniform(0, 3) ? any_symbol() : 0;
      }
      flagged += e;
      const bool hit = collaborative || uniform(0, 2) != 0;
      for (int c : cols) {
        if (hit) fc.rx[r][c] ^= nonzero_symbol();
      }
    }
    const std::string tag = std::string(collaborative ? "collaborative" : "single") +
                            " erasure frame " + std::to_string(iter) + " (l " +
                            std::to_string(p.rows) + ", N " + std::to_string(p.length) + ", t " +
                            std::to_string(t) + ")";
    ErasureRun run = run_flagged(m, 5, fc.rx, flags);
    const bool any_change = changed_symbols(fc.rx, fc.code) != 0;
    CHECK(run.st.erasures == flagged, tag + ": ERASURES");
    if (collaborative) {
      // The true locator is found when the stacked equations at its length
      // have full rank. Below that no outcome is promised.
      std::vector<int> located;
      for (int c : cols) {
        for (int r = 0; r < p.rows; r++) {
          if (!flags[r][c]) {
            located.push_back(c);
            break;
          }
        }
      }
      const int true_len = static_cast<int>(located.size());
      Rows seqs(p.rows);
      for (int r = 0; r < p.rows; r++) {
        std::vector<int> erased;
        for (int c = p.length - 1; c >= 0; c--) {
          if (flags[r][c]) erased.push_back(c);
        }
        seqs[r] = tkm::modified_syndromes(tkm::syndromes(fc.rx[r], p.dim[r]), erased);
      }
      if (tkm::stacked_rank(seqs, true_len) < true_len) {
        ambiguous++;
        if (run.st.outcome == tkm::kOutFailed && p.policy != tkm::kPolicyDrop) {
          CHECK(erase_bits_match(run.out, p, flags), tag + ": ERASE bits");
        }
        continue;
      }
    }
    CHECK(run.st.outcome == (any_change ? tkm::kOutCorrected : tkm::kOutClean),
          tag + ": outcome " + std::to_string(run.st.outcome) + " cause " +
              std::to_string(run.st.cause));
    if (run.st.outcome == tkm::kOutCorrected || run.st.outcome == tkm::kOutClean) {
      corrected++;
      CHECK(unpack_info(run.out, fc.info_stream.size()) == fc.info_stream, tag + ": data");
      CHECK(run.st.corrected == changed_symbols(fc.rx, fc.code), tag + ": CORRECTED");
      for (const auto& b : run.out.beats) CHECK(b.flags == 0 && !b.mark, tag + ": ERASE on success");
    }

    // Profile without erasures, and a build without them, ignore the flags
    tkm::Profile off = p;
    off.erasure_en = 0;
    m.commit(6, off);
    ErasureRun ignored = run_flagged(m, 6, fc.rx, flags);
    CHECK(ignored.st.erasures == 0, tag + ": ERASURES with erasure_en 0");
    ErasureRun flagless = run_flagged(m, 6, fc.rx, Rows(p.rows, std::vector<uint8_t>(p.length, 0)));
    CHECK(tkm::unpack_status(ignored.out.status).cause == flagless.st.cause &&
              ignored.st.outcome == flagless.st.outcome,
          tag + ": flags change a profile without erasures");
    ErasureRun built = run_flagged(plain, 5, fc.rx, flags);
    CHECK(built.st.erasures == 0 && built.st.outcome == flagless.st.outcome &&
              built.st.cause == flagless.st.cause,
          tag + ": flags change a build without erasures");
    for (const auto& b : built.out.beats) CHECK(b.flags == 0, tag + ": ERASE without erasures");
  }
  std::printf("random erasure frames: %d decoded, %d rank-deficient at the true length\n",
              corrected, ambiguous);
  CHECK(corrected > 300, "erasure frames: too few decoded");
}

// =============================================================================
// Encoder
// =============================================================================
tkm::Profile random_encoder_profile() {
  for (;;) {
    tkm::Profile p;
    p.rows = uniform(1, 8);
    p.length = uniform(32, 255);
    int sum = 0, max_dim = 0;
    for (int r = 0; r < p.rows; r++) {
      p.dim[r] = p.length - uniform(1, std::min(32, p.length - 1));
      sum += p.length - p.dim[r];
      max_dim = std::max(max_dim, p.dim[r]);
    }
    p.cap = std::min(sum / (p.rows + 1), p.length - max_dim);
    if (tkm::validate(p) == 0) return p;
  }
}

std::vector<tkm::InBeat> info_beats(const std::vector<uint8_t>& info, int id) {
  std::vector<tkm::InBeat> beats((info.size() + 15) / 16);
  for (size_t i = 0; i < info.size(); i++) beats[i / 16].data[i % 16] = info[i];
  for (auto& b : beats) b.profile = static_cast<uint8_t>(id);
  if (!beats.empty()) beats.back().last = true;
  return beats;
}

void test_encoder() {
  tkm::Model m;

  // Generator and its table words
  for (int iter = 0; iter < 100; iter++) {
    tkm::Profile p = random_encoder_profile();
    for (int r = 0; r < p.rows; r++) {
      const int parity = p.length - p.dim[r];
      std::vector<uint8_t> g = tkm::generator(p.length, p.dim[r]);
      CHECK(static_cast<int>(g.size()) == parity + 1 && g[parity] == 1, "generator degree");
      for (int j = p.dim[r]; j < p.length; j++) {
        CHECK(tkm::poly_eval(g, tkm::gf_alpha_pow(j)) == 0, "generator root");
      }
      CHECK(tkm::poly_eval(g, tkm::gf_alpha_pow(p.dim[r] - 1)) != 0, "generator extra root");
      for (int half = 0; half < 2; half++) {
        const auto word = tkm::gen_table_word(p, r, half);
        for (int k = 0; k < 16; k++) {
          const int i = 16 * half + k;
          CHECK(word[k] == (i < parity ? g[i] : 0), "generator table word");
        }
      }
    }
  }
  CHECK(tkm::gen_table_address(5, 3, 1) == 0x57 && tkm::gen_table_address(15, 7, 0) == 0xfe,
        "generator table address");
  // RS(255,223) generator, alpha^223 .. alpha^254: check the constant term
  // against the product of the roots
  {
    uint8_t product = 1;
    for (int j = 223; j < 255; j++) product = tkm::gf_mul(product, tkm::gf_alpha_pow(j));
    CHECK(tkm::generator(255, 223)[0] == product, "generator constant term");
  }

  // Frames: encode, add errors, decode
  for (int iter = 0; iter < 200; iter++) {
    tkm::Profile p = random_encoder_profile();
    const int id = iter % 16;
    CHECK(m.commit(id, p) == 0, "encoder profile");
    int info_count = 0;
    for (int r = 0; r < p.rows; r++) info_count += p.dim[r];
    std::vector<uint8_t> info(info_count);
    for (auto& v : info) v = any_symbol();
    const std::string tag = "encoder frame " + std::to_string(iter);

    const uint32_t frames_before = m.enc_frames();
    tkm::EncOut enc = m.encode_frame(info_beats(info, id));
    CHECK(enc.output && !enc.length_error && m.enc_frames() == frames_before + 1, tag + ": output");
    CHECK(static_cast<int>(enc.beats.size()) == tkm::frame_beats(p.rows, p.length), tag + ": beats");
    bool format = true;
    for (size_t b = 0; b < enc.beats.size(); b++) {
      format = format && enc.beats[b].flags == 0 && enc.beats[b].profile == id &&
               enc.beats[b].last == (b + 1 == enc.beats.size());
    }
    for (int k = p.rows * p.length; k < 16 * static_cast<int>(enc.beats.size()); k++) {
      format = format && enc.beats.back().data[k % 16] == 0;
    }
    CHECK(format, tag + ": tuser, tlast or padding");

    Rows rows;
    tkm::from_beats(enc.beats, p.rows, p.length, &rows, nullptr);
    for (int r = 0; r < p.rows; r++) {
      bool zero = true;
      for (uint8_t v : tkm::syndromes(rows[r], p.dim[r])) zero = zero && v == 0;
      CHECK(zero, tag + ": row not a codeword");
    }
    CHECK(tkm::info_stream(p, rows) == info, tag + ": information not systematic");

    tkm::FrameOut clean = m.frame(enc.beats);
    CHECK(tkm::unpack_status(clean.status).outcome == tkm::kOutClean &&
              unpack_info(clean, info.size()) == info,
          tag + ": decode of the encoded frame");

    FrameCase fc;
    fc.code = rows;
    fc.rx = rows;
    fc.info_stream = info;
    int tg = 32;
    for (int r = 0; r < p.rows; r++) tg = std::min(tg, (p.length - p.dim[r]) / 2);
    if (tg > 0) {
      add_errors(fc, distinct_columns(uniform(1, tg), 0, p.length - 1), all_rows(p.rows));
      run_frame(m, id, fc, tag + ": decode with errors", tkm::kOutCorrected);
    }

    // Wrong lengths
    std::vector<tkm::InBeat> beats = info_beats(info, id);
    if (beats.size() > 1) {
      std::vector<tkm::InBeat> early(beats.begin(), beats.end() - 1);
      early.back().last = true;
      std::vector<uint8_t> padded = info;
      for (size_t i = 16 * early.size(); i < padded.size(); i++) padded[i] = 0;
      const uint32_t errs = m.enc_len_err();
      tkm::EncOut e = m.encode_frame(early);
      CHECK(e.output && e.short_frame && e.length_error && m.enc_len_err() == errs + 1,
            tag + ": short frame");
      Rows got;
      tkm::from_beats(e.beats, p.rows, p.length, &got, nullptr);
      CHECK(got == tkm::encode_rows(p, padded), tag + ": short frame completed with zeros");
    }
    std::vector<tkm::InBeat> late = beats;
    late.back().last = false;
    for (int k = uniform(1, 3); k > 0; k--) {
      tkm::InBeat extra;
      for (auto& v : extra.data) v = any_symbol();
      late.push_back(extra);
    }
    late.back().last = true;
    tkm::EncOut lo = m.encode_frame(late);
    CHECK(lo.output && lo.long_frame && lo.beats.size() == enc.beats.size() &&
              std::equal(lo.beats.begin(), lo.beats.end(), enc.beats.begin(),
                         [](const tkm::InBeat& a, const tkm::InBeat& b) {
                           return a.data == b.data && a.last == b.last;
                         }),
          tag + ": long frame");
  }

  // Uncommitted profile
  tkm::Model fresh;
  tkm::EncOut none = fresh.encode_frame(info_beats(std::vector<uint8_t>(40, 1), 3));
  CHECK(!none.output && none.beats.empty() && none.profile_error && fresh.enc_frames() == 0 &&
            fresh.enc_len_err() == 1,
        "encoder: uncommitted profile");
  tkm::Model no_encoder(0x11d, tkm::Build{true, false});
  no_encoder.commit(0, make_profile(1, 64, {48}, 8));
  CHECK(!no_encoder.encode_frame(info_beats(std::vector<uint8_t>(48, 1), 0)).output,
        "encoder: build without the encoder");
}

// =============================================================================
// Generated frames
// =============================================================================
// Widest valid radius cap for a generated frame
tkm::Profile file_profile(const tkm::FileFrame& f) {
  tkm::Profile p;
  p.rows = f.rows;
  p.length = f.length;
  int sum = 0;
  int max_dim = 0;
  for (int r = 0; r < f.rows; r++) {
    p.dim[r] = f.dims[r];
    sum += f.length - f.dims[r];
    max_dim = std::max(max_dim, f.dims[r]);
  }
  p.cap = std::min(sum / (f.rows + 1), f.length - max_dim);
  return p;
}

int g_rows_in_radius = 0;
int g_rows_outside_agree = 0;
int g_rows_outside_differ = 0;
int g_frames_collaborative = 0;
int g_frames_beyond = 0;
int g_frames_beyond_rank = 0;

// A frame with flags: every row alone against reedsolo, then the frame
void test_generated_erasures(const tkm::FileFrame& f, const std::string& path) {
  const std::string tag = path + " frame " + std::to_string(f.index);
  Rows flags(f.rows, std::vector<uint8_t>(f.length, 0));
  for (int r = 0; r < f.rows; r++) {
    for (int c : f.erased[r]) flags[r].at(c) = 1;
  }

  // Located columns of the frame: an unflagged error in some row
  std::vector<int> located;
  for (int c = f.length - 1; c >= 0; c--) {
    for (int r = 0; r < f.rows; r++) {
      if (f.rx[r][c] != f.cw[r][c] && !flags[r][c]) {
        located.push_back(c);
        break;
      }
    }
  }

  bool frame_in_radius = true;
  for (int r = 0; r < f.rows; r++) {
    const int parity = f.length - f.dims[r];
    const int erased = static_cast<int>(f.erased[r].size());
    int errors = 0;
    for (int c = 0; c < f.length; c++) {
      if (f.rx[r][c] != f.cw[r][c] && !flags[r][c]) errors++;
      if (f.rx[r][c] != f.cw[r][c]) {
        CHECK(flags[r][c] || std::find(f.err.begin(), f.err.end(), c) != f.err.end(),
              tag + ": err list");
      }
    }
    if (parity - erased < 2 * static_cast<int>(located.size())) frame_in_radius = false;

    // The row alone, l = 1 with erasures on
    tkm::Model single;
    tkm::Profile p;
    p.rows = 1;
    p.length = f.length;
    p.dim[0] = f.dims[r];
    p.cap = parity / 2;
    p.erasure_en = 1;
    CHECK(single.commit(0, p) == 0, tag + ": row profile");
    const Rows row_flags = {flags[r]};
    tkm::FrameOut out = single.frame(tkm::to_beats({f.rx[r]}, 0, &row_flags));
    tkm::Status st = tkm::unpack_status(out.status);
    const bool model_ok = st.outcome == tkm::kOutCorrected || st.outcome == tkm::kOutClean;
    std::vector<uint8_t> model_info = unpack_info(out, f.dims[r]);
    const std::string row_tag = tag + " row " + std::to_string(r) + " (errors " +
                                std::to_string(errors) + ", erasures " + std::to_string(erased) +
                                ", N-K " + std::to_string(parity) + ")";
    CHECK(f.dec_ok[r] >= 0, row_tag + ": no reedsolo decode in the file");
    std::vector<uint8_t> rs_info;
    if (f.dec_ok[r] == 1) {
      for (int c = f.length - 1; c >= parity; c--) rs_info.push_back(f.dec[r][c]);
    }

    if (2 * errors + erased <= parity) {
      g_rows_in_radius++;
      CHECK(f.dec_ok[r] == 1 && f.dec[r] == f.cw[r], row_tag + ": reedsolo decode");
      std::vector<uint8_t> info;
      for (int c = f.length - 1; c >= parity; c--) info.push_back(f.cw[r][c]);
      CHECK(model_ok && model_info == info,
            row_tag + ": model row decode, outcome " + std::to_string(st.outcome) + " cause " +
                std::to_string(st.cause));
      CHECK(st.erasures == erased, row_tag + ": ERASURES");
    } else if (model_ok && f.dec_ok[r] == 1) {
      CHECK(model_info == rs_info, row_tag + ": model and reedsolo decode differently");
      g_rows_outside_agree++;
    } else if (model_ok != (f.dec_ok[r] == 1)) {
      g_rows_outside_differ++;
    } else {
      g_rows_outside_agree++;
    }
  }

  // The frame, when its located columns fit every row twice
  tkm::Model m;
  tkm::Profile p = file_profile(f);
  p.erasure_en = 1;
  CHECK(m.commit(0, p) == 0, tag + ": profile");
  tkm::FrameOut out = m.frame(tkm::to_beats(f.rx, 0, &flags));
  tkm::Status st = tkm::unpack_status(out.status);
  const int t = static_cast<int>(located.size());
  int equations = 0;
  bool errata = true;
  for (int r = 0; r < f.rows; r++) {
    const int parity = f.length - f.dims[r];
    const int erased = static_cast<int>(f.erased[r].size());
    equations += std::max(0, parity - erased - t);
    int unflagged = 0;
    for (int c : located) unflagged += !flags[r][c];
    errata = errata && erased + unflagged <= parity;
  }
  std::vector<uint8_t> info;
  for (int c = f.length - 1; c >= 0; c--) {
    for (int r = 0; r < f.rows; r++) {
      if (c >= f.length - f.dims[r]) info.push_back(f.cw[r][c]);
    }
  }
  const bool decoded = (st.outcome == tkm::kOutCorrected || st.outcome == tkm::kOutClean) &&
                       unpack_info(out, info.size()) == info;
  const std::string seen = ", outcome " + std::to_string(st.outcome) + " cause " +
                           std::to_string(st.cause);
  if (frame_in_radius && t <= p.cap) {
    // Every row spans the located columns, so the locator is unique
    g_frames_collaborative++;
    CHECK(decoded, tag + ": frame decode" + seen);
    CHECK(st.t == (st.outcome == tkm::kOutClean ? 0 : t), tag + ": T");
  } else if (t <= p.cap && equations >= t && errata) {
    // Beyond the rows' own radius only a rank below t may stop the frame
    g_frames_beyond++;
    if (!decoded) {
      CHECK(st.outcome == tkm::kOutFailed && tkm::stacked_rank(out.seqs, t) < t,
            tag + ": collaborative frame decode" + seen);
      g_frames_beyond_rank++;
    }
  }
}

void test_generated_trials(const tkm::FileFrame& f, const std::string& path);

void test_generated(const std::string& path) {
  std::vector<tkm::FileFrame> frames;
  try {
    frames = tkm::read_frame_file(path);
  } catch (const std::exception& e) {
    fail(e.what());
    return;
  }
  CHECK(!frames.empty(), path + ": no frames");
  std::printf("%s: %zu frames\n", path.c_str(), frames.size());
  tkm::Model m;
  for (const auto& f : frames) {
    if (f.has_trials) {
      test_generated_trials(f, path);
      continue;
    }
    if (f.has_erasures) {
      test_generated_erasures(f, path);
      continue;
    }
    const std::string tag = path + " frame " + std::to_string(f.index);
    tkm::Profile p = file_profile(f);
    int tg = 32;
    for (int r = 0; r < f.rows; r++) tg = std::min(tg, (f.length - f.dims[r]) / 2);
    CHECK(m.commit(0, p) == 0, tag + ": profile");

    for (int r = 0; r < f.rows; r++) {
      bool zero = true;
      for (uint8_t s : tkm::syndromes(f.cw[r], f.dims[r])) zero = zero && s == 0;
      CHECK(zero, tag + ": galois codeword has syndromes");
      std::vector<uint8_t> info;
      for (int c = f.length - 1; c >= f.length - f.dims[r]; c--) info.push_back(f.cw[r][c]);
      CHECK(tkm::encode(info, f.length, f.dims[r]) == f.cw[r], tag + ": encode differs");
      std::vector<int> diff;
      for (int c = f.length - 1; c >= 0; c--) {
        if (f.cw[r][c] != f.rx[r][c]) diff.push_back(c);
      }
      for (int c : diff) {
        CHECK(std::find(f.err.begin(), f.err.end(), c) != f.err.end(), tag + ": err list");
      }
    }

    // Within t_g the model must agree with the single-row decodes
    tkm::FrameOut out = m.frame(tkm::to_beats(f.rx, 0));
    tkm::Status st = tkm::unpack_status(out.status);
    const int t = static_cast<int>(f.err.size());
    if (t <= tg) {
      CHECK(st.outcome == (t ? tkm::kOutCorrected : tkm::kOutClean), tag + ": outcome");
      for (int r = 0; r < f.rows; r++) {
        if (f.dec_ok[r] >= 0) CHECK(f.dec_ok[r] == 1 && f.dec[r] == f.cw[r], tag + ": galois decode");
      }
      std::vector<uint8_t> info;
      for (int c = f.length - 1; c >= 0; c--) {
        for (int r = 0; r < f.rows; r++) {
          if (c >= f.length - f.dims[r]) info.push_back(f.cw[r][c]);
        }
      }
      CHECK(unpack_info(out, info.size()) == info, tag + ": corrected data");
    } else if (t <= p.cap) {
      // Every row is hit, so the collaborative decode must succeed
      CHECK(st.outcome == tkm::kOutCorrected && st.t == t, tag + ": collaborative decode");
      std::vector<uint8_t> info;
      for (int c = f.length - 1; c >= 0; c--) {
        for (int r = 0; r < f.rows; r++) {
          if (c >= f.length - f.dims[r]) info.push_back(f.cw[r][c]);
        }
      }
      CHECK(unpack_info(out, info.size()) == info, tag + ": collaborative data");
    } else if (std::count(f.dec_ok.begin(), f.dec_ok.end(), 1) == f.rows) {
      // Every single-row decode succeeded; the model's success must agree
      if (st.outcome == tkm::kOutCorrected) {
        std::vector<uint8_t> info;
        for (int c = f.length - 1; c >= 0; c--) {
          for (int r = 0; r < f.rows; r++) {
            if (c >= f.length - f.dims[r]) info.push_back(f.dec[r][c]);
          }
        }
        CHECK(unpack_info(out, info.size()) == info, tag + ": disagrees with galois");
      }
    }
  }
}

// =============================================================================
// Header frames
// =============================================================================
tkm::HeaderWord header_with_errors(const tkm::HeaderWord& word, int count) {
  tkm::HeaderWord out = word;
  for (int s : distinct_columns(count, 0, tkm::kHdrLength - 1)) out[s] ^= nonzero_symbol();
  return out;
}

tkm::Profile random_header_profile() {
  tkm::Profile p;
  p.rows = uniform(1, 8);
  p.length = uniform(32, 255);
  for (int r = 0; r < p.rows; r++) p.dim[r] = p.length - uniform(1, std::min(32, p.length - 1));
  return p;
}

// Header beats, then the data beats of rx under the header's profile
std::vector<tkm::InBeat> header_beats(const tkm::HeaderWord& word, const Rows& rx, int tag) {
  std::vector<tkm::InBeat> beats(tkm::kHdrBeats);
  for (int s = 0; s < tkm::kHdrLength; s++) beats[s / tkm::kLanes].data[s % tkm::kLanes] = word[s];
  beats[0].profile = static_cast<uint8_t>(tag);
  beats[0].header = true;
  beats[1].profile = static_cast<uint8_t>(any_symbol() & 0xf);
  beats[1].flags = 0xffff;
  for (tkm::InBeat beat : tkm::to_beats(rx, any_symbol() & 0xf)) {
    beat.header = any_symbol() & 1;
    beats.push_back(beat);
  }
  return beats;
}

void test_header_code() {
  // Encoding and correction up to 12 errors
  for (int i = 0; i < 400; i++) {
    const tkm::Profile p = random_header_profile();
    const tkm::HeaderInfo info = tkm::header_info(p);
    const tkm::HeaderWord word = tkm::header_encode(info);
    std::vector<uint8_t> row(tkm::kHdrLength);
    for (int s = 0; s < tkm::kHdrLength; s++) row[tkm::kHdrLength - 1 - s] = word[s];
    for (uint8_t v : tkm::syndromes(row, tkm::kHdrInfo)) CHECK(v == 0, "header word has syndromes");
    for (int k = 0; k < tkm::kHdrInfo; k++) CHECK(word[k] == info[k], "header information first");

    const int errors = i % (tkm::kHdrT + 1);
    tkm::HdrCfg cfg;
    cfg.enable = 1;
    cfg.cap = uniform(0, 63);
    cfg.policy = uniform(0, 2);
    cfg.erasure_en = uniform(0, 1);
    const tkm::HeaderResult res = tkm::header_decode(header_with_errors(word, errors), cfg);
    const std::string tag = "header " + std::to_string(i) + " with " + std::to_string(errors) +
                            " errors";
    CHECK(res.cause == tkm::kCauseNone, tag + ": cause " + std::to_string(res.cause));
    CHECK(res.fixed == errors, tag + ": fixed " + std::to_string(res.fixed));
    CHECK(res.word == word, tag + ": corrected word");
    CHECK(res.prof.rows == p.rows && res.prof.length == p.length, tag + ": l or N");
    bool dims = true;
    for (int r = 0; r < 8; r++) dims = dims && res.prof.dim[r] == (r < p.rows ? p.dim[r] : 0);
    CHECK(dims, tag + ": K_r");
    CHECK(res.prof.policy == cfg.policy && res.prof.erasure_en == cfg.erasure_en, tag + ": cfg");

    // The applied cap passes the commit rules 5 and 6
    tkm::Profile applied = res.prof;
    CHECK(tkm::validate(applied) == 0, tag + ": applied profile refused");
    int sum = 0;
    int smallest = 32;
    for (int r = 0; r < p.rows; r++) {
      sum += p.length - p.dim[r];
      smallest = std::min(smallest, p.length - p.dim[r]);
    }
    CHECK(applied.cap == std::min({cfg.cap, sum / (p.rows + 1), smallest}), tag + ": cap");
  }

  // One error in an information symbol
  {
    const tkm::HeaderWord word = tkm::header_encode(tkm::header_info(random_header_profile()));
    tkm::HeaderWord other = word;
    other[1] ^= 0x5a;
    const tkm::HeaderResult res = tkm::header_decode(other, tkm::HdrCfg{1, 0, 0, 0});
    CHECK(res.fixed == 1 && res.word == word, "one error in u_1");
  }

  // Checks in the order of the specification
  struct Rule {
    std::string name;
    int rows, length;
    std::array<int, 8> fields;
    int spare_low, spare_top, policy, cause;
  };
  const std::vector<Rule> rules = {
      {"spare low", 2, 100, {3, 4}, 1, 0, 0, tkm::kCauseSpare},
      {"spare top", 2, 100, {3, 4}, 0, 0x80, 0, tkm::kCauseSpare},
      {"spare before length", 1, 20, {3}, 0x10, 0, 3, tkm::kCauseSpare},
      {"length", 1, 31, {3}, 0, 0, 0, tkm::kCauseHdrLength},
      {"length zero", 8, 0, {0}, 0, 0, 0, tkm::kCauseHdrLength},
      {"length before policy", 1, 5, {3}, 0, 0, 3, tkm::kCauseHdrLength},
      {"dim row 0", 1, 32, {31}, 0, 0, 0, tkm::kCauseHdrDim},
      {"dim row 7", 8, 32, {1, 2, 3, 4, 5, 6, 7, 31}, 0, 0, 0, tkm::kCauseHdrDim},
      {"dim before policy", 3, 32, {0, 31, 0}, 0, 0, 3, tkm::kCauseHdrDim},
      {"dim past l unchecked", 3, 32, {0, 30, 0, 31, 31, 31, 31, 31}, 0, 0, 0, tkm::kCauseNone},
      {"policy", 4, 200, {31, 31, 31, 31}, 0, 0, 3, tkm::kCauseHdrPolicy},
      {"longest", 8, 255, {31, 31, 31, 31, 31, 31, 31, 31}, 0, 0, 2, tkm::kCauseNone},
      {"shortest", 1, 32, {30}, 0, 0, 1, tkm::kCauseNone},
  };
  for (const Rule& rule : rules) {
    const tkm::HeaderWord word = tkm::header_encode(
        tkm::header_info(rule.rows, rule.length, rule.fields, rule.spare_low, rule.spare_top));
    for (int errors : {0, 7, 12}) {
      tkm::HdrCfg cfg{1, 63, 1, rule.policy};
      const tkm::HeaderResult res = tkm::header_decode(header_with_errors(word, errors), cfg);
      CHECK(res.cause == rule.cause, "rule " + rule.name + ": cause " + std::to_string(res.cause));
      CHECK(res.fixed == errors, "rule " + rule.name + ": fixed");
    }
  }

  // The egress header beat in the register layouts
  tkm::Profile p;
  p.rows = 3;
  p.length = 200;
  p.dim[0] = 180;
  p.dim[1] = 190;
  p.dim[2] = 199;
  p.cap = 7;
  p.erasure_en = 1;
  p.policy = 2;
  const std::array<uint8_t, 16> beat = tkm::header_beat_data(p);
  const std::array<uint8_t, 16> want = {0x03, 0xc8, 0x07, 0x85, 180, 190, 199, 0,
                                        0,    0,    0,    0,    0,   0,   0,   0};
  CHECK(beat == want, "egress header beat layout");
  CHECK(tkm::hdr_cfg_word(tkm::hdr_cfg_of(0x07ff0001u)) == 0x073f0001u, "HDR_CFG fields");
}

// Header frames through the model against the same frame under a committed
// profile equal to the applied one
void test_header_frames() {
  tkm::Model m;
  tkm::Model ref;
  for (int i = 0; i < 300; i++) {
    const tkm::Profile p = random_header_profile();
    tkm::HdrCfg cfg;
    cfg.enable = 1;
    cfg.cap = uniform(0, 40);
    cfg.erasure_en = uniform(0, 1);
    cfg.policy = uniform(0, 2);
    m.set_hdr_cfg(cfg);
    const int header_errors = uniform(0, 12);
    const tkm::HeaderWord word =
        header_with_errors(tkm::header_encode(tkm::header_info(p)), header_errors);
    tkm::Profile applied = p;
    applied.cap = tkm::applied_cap(cfg.cap, p);
    applied.erasure_en = cfg.erasure_en;
    applied.policy = cfg.policy;
    CHECK(ref.commit(5, applied) == 0, "header profile refused as a commit");

    FrameCase fc = make_frame(applied);
    const int t = uniform(0, applied.cap + 2);
    add_errors(fc, distinct_columns(t, 0, p.length - 1), all_rows(p.rows));
    Rows flags(p.rows, std::vector<uint8_t>(p.length, 0));
    for (int e = uniform(0, 6); e > 0; e--) flags[uniform(0, p.rows - 1)][uniform(0, p.length - 1)] = 1;

    const int tag = uniform(0, 15);
    std::vector<tkm::InBeat> beats = header_beats(word, fc.rx, tag);
    const std::vector<tkm::InBeat> plain = tkm::to_beats(fc.rx, 5, &flags);
    for (size_t b = 0; b < plain.size(); b++) beats[b + 2].flags = plain[b].flags;
    const tkm::FrameOut got = m.frame(beats);
    const tkm::FrameOut want = ref.frame(plain);
    const tkm::Status gs = tkm::unpack_status(got.status);
    const tkm::Status ws = tkm::unpack_status(want.status);
    const std::string label = "header frame " + std::to_string(i);
    CHECK(gs.header == 1 && gs.hdr_fixed == header_errors && gs.profile == tag, label + ": fields");
    CHECK(gs.outcome == ws.outcome && gs.cause == ws.cause && gs.t == ws.t &&
              gs.erasures == ws.erasures && gs.corrected == ws.corrected,
          label + ": status differs from the committed frame");
    CHECK(got.has_profile && got.prof.cap == applied.cap, label + ": applied profile");
    if (want.beats.empty()) {
      CHECK(got.beats.empty(), label + ": data of a dropped frame");
      continue;
    }
    CHECK(got.beats.size() == want.beats.size() + 1, label + ": beat count");
    if (got.beats.size() != want.beats.size() + 1) continue;
    const tkm::OutBeat& head = got.beats[0];
    CHECK(head.header && !head.last && head.flags == 0 && head.mark == want.beats[0].mark &&
              head.data == tkm::header_beat_data(applied),
          label + ": header beat");
    for (size_t b = 0; b < want.beats.size(); b++) {
      const tkm::OutBeat& a = got.beats[b + 1];
      const tkm::OutBeat& w = want.beats[b];
      CHECK(!a.header && a.data == w.data && a.flags == w.flags && a.mark == w.mark &&
                a.last == w.last,
            label + ": data beat " + std::to_string(b));
    }
  }

  // Outcomes in the order of Interface 9.4
  tkm::Profile p;
  p.rows = 2;
  p.length = 64;
  p.dim[0] = 48;
  p.dim[1] = 50;
  const tkm::HeaderWord good = tkm::header_encode(tkm::header_info(p));
  const tkm::HeaderWord bad = tkm::header_encode(tkm::header_info(2, 64, {15, 13}, 0, 1));
  const tkm::HeaderWord good_4 = header_with_errors(good, 4);
  tkm::HeaderWord good_13 = good;
  for (int s = 0; s < 13; s++) good_13[s] ^= 0x80;
  FrameCase fc = make_frame(p);
  auto run = [&](const tkm::HeaderWord& word, int keep, const tkm::HdrCfg& cfg) {
    m.set_hdr_cfg(cfg);
    std::vector<tkm::InBeat> beats = header_beats(word, fc.rx, 9);
    if (keep > 0) {
      beats.resize(keep);
      for (auto& b : beats) b.last = false;
      beats.back().last = true;
    } else {
      beats.back().last = false;
      for (int extra = -keep; extra > 0; extra--) beats.push_back(beats[2]);
      beats.back().last = true;
    }
    return m.frame(beats);
  };
  const tkm::HdrCfg on{1, 10, 0, 0};
  const tkm::HdrCfg off{0, 10, 0, 0};
  const tkm::HdrCfg bad_policy{1, 10, 0, 3};
  const int full = 2 + tkm::frame_beats(2, 64);
  struct Case {
    std::string name;
    const tkm::HeaderWord* word;
    int keep;
    tkm::HdrCfg cfg;
    int outcome, cause, fixed;
  };
  const std::vector<Case> cases = {
      {"disabled", &good, full, off, tkm::kOutProfile, 0, 0},
      {"disabled and short", &good, 1, off, tkm::kOutProfile, 0, 0},
      {"tlast on beat 0", &good, 1, on, tkm::kOutShort, 0, 0},
      {"tlast on beat 1", &bad, 2, bad_policy, tkm::kOutShort, 0, 0},
      {"tlast on beat 1 of a corrected header", &good_4, 2, on, tkm::kOutShort, 0, 4},
      {"tlast on beat 1 of a failed header", &good_13, 2, on, tkm::kOutShort, 0, 0},
      {"spare", &bad, full, on, tkm::kOutHeader, tkm::kCauseSpare, 0},
      {"spare and short", &bad, 3, on, tkm::kOutHeader, tkm::kCauseSpare, 0},
      {"policy and long", &good, -3, bad_policy, tkm::kOutHeader, tkm::kCauseHdrPolicy, 0},
      {"short data", &good, full - 1, on, tkm::kOutShort, 0, 0},
      {"long data", &good, -1, on, tkm::kOutLong, 0, 0},
      {"good", &good, full, on, tkm::kOutClean, 0, 0},
  };
  for (const Case& c : cases) {
    const tkm::FrameOut out = run(*c.word, c.keep, c.cfg);
    const tkm::Status st = tkm::unpack_status(out.status);
    CHECK(st.outcome == c.outcome && st.cause == c.cause && st.hdr_fixed == c.fixed &&
              st.header == 1 && st.t == 0 && st.erasures == 0 && st.corrected == 0,
          "header outcome " + c.name + ": outcome " + std::to_string(st.outcome) + " cause " +
              std::to_string(st.cause));
    const size_t beats = st.outcome == tkm::kOutClean ? 1 + 7 : 0;
    CHECK(out.beats.size() == beats, "header outcome " + c.name + ": data beats");
  }

  // Past the radius the decode fails or lands on another codeword 12 away
  for (int i = 0; i < 50; i++) {
    const tkm::HeaderResult res =
        tkm::header_decode(header_with_errors(good, uniform(13, 32)), on);
    CHECK((res.cause == tkm::kCauseHeader && res.fixed == 0) || res.fixed == tkm::kHdrT,
          "header past the radius: cause " + std::to_string(res.cause) + " fixed " +
              std::to_string(res.fixed));
  }

  // HDR_CFG is taken from the model when the frame starts, and reset clears it
  m.reset();
  CHECK(m.hdr_cfg().enable == 0, "HDR_CFG after reset");
  tkm::Model no_erasures(0x11d, tkm::Build{false, true});
  no_erasures.set_hdr_cfg(tkm::HdrCfg{1, 5, 1, 0});
  CHECK(no_erasures.hdr_cfg().erasure_en == 0, "ERASURE_EN without erasures");
}

// Encoder headers: two header beats, then the frame, every beat tagged
void test_header_encoder() {
  tkm::Model m;
  for (int i = 0; i < 100; i++) {
    const int id = i % 16;
    tkm::Profile p = random_header_profile();
    for (int r = p.rows; r < 8; r++) p.dim[r] = uniform(0, 255);
    int sum = 0;
    int max_dim = 0;
    for (int r = 0; r < p.rows; r++) {
      sum += p.length - p.dim[r];
      max_dim = std::max(max_dim, p.dim[r]);
    }
    p.cap = std::min(sum / (p.rows + 1), p.length - max_dim);
    p.policy = uniform(0, 2);
    CHECK(m.commit(id, p) == 0, "encoder profile refused");
    int info_count = 0;
    for (int r = 0; r < p.rows; r++) info_count += p.dim[r];
    std::vector<uint8_t> info(info_count);
    for (auto& v : info) v = any_symbol();
    std::vector<tkm::InBeat> in = info_beats(info, id);
    const tkm::EncOut plain = m.encode_frame(in);
    in[0].header = true;
    const tkm::EncOut headed = m.encode_frame(in);
    const std::string label = "encoder header " + std::to_string(i);
    CHECK(headed.output && headed.beats.size() == plain.beats.size() + 2, label + ": beats");
    if (headed.beats.size() != plain.beats.size() + 2) continue;
    tkm::HeaderWord word{};
    for (int s = 0; s < tkm::kHdrLength; s++) word[s] = headed.beats[s / 16].data[s % 16];
    tkm::Profile bare = p;
    for (int r = p.rows; r < 8; r++) bare.dim[r] = 0;
    CHECK(word == tkm::header_encode(tkm::header_info(bare)), label + ": header symbols");
    for (size_t b = 0; b < headed.beats.size(); b++) {
      const tkm::InBeat& beat = headed.beats[b];
      CHECK(beat.header == (b == 0) && beat.profile == id && beat.flags == 0 &&
                beat.last == (b + 1 == headed.beats.size()),
            label + ": sideband of beat " + std::to_string(b));
      if (b >= 2) CHECK(beat.data == plain.beats[b - 2].data, label + ": data beat");
    }

    // Looped into the decoder as a header frame, it is clean under its profile
    m.set_hdr_cfg(tkm::HdrCfg{1, 63, 0, 0});
    const tkm::FrameOut out = m.frame(headed.beats);
    const tkm::Status st = tkm::unpack_status(out.status);
    CHECK(st.outcome == tkm::kOutClean && st.header == 1 && st.profile == id, label + ": loopback");
  }
}

// Header decodes against galois: lines "hdr <sent> <received> <errors> <decoded or fail>"
void test_header_galois(const std::string& path) {
  FILE* in = std::fopen(path.c_str(), "r");
  if (!in) {
    fail("cannot open " + path);
    return;
  }
  char sent[80];
  char received[80];
  char verdict[80];
  int errors = 0;
  int count = 0;
  int failed = 0;
  int miscorrected = 0;
  auto parse = [](const char* text, tkm::HeaderWord* word) {
    if (std::strlen(text) != 2 * tkm::kHdrLength) return false;
    for (int s = 0; s < tkm::kHdrLength; s++) {
      char byte[3] = {text[2 * s], text[2 * s + 1], 0};
      (*word)[s] = static_cast<uint8_t>(std::strtoul(byte, nullptr, 16));
    }
    return true;
  };
  while (std::fscanf(in, " hdr %79s %79s %d %79s", sent, received, &errors, verdict) == 4) {
    tkm::HeaderWord tx{};
    tkm::HeaderWord rx{};
    tkm::HeaderWord decoded{};
    const bool galois_failed = std::strcmp(verdict, "fail") == 0;
    if (!parse(sent, &tx) || !parse(received, &rx) || (!galois_failed && !parse(verdict, &decoded))) {
      fail(path + ": bad line " + std::to_string(count + 1));
      break;
    }
    count++;
    const tkm::HeaderResult res = tkm::header_decode(rx, tkm::HdrCfg{1, 63, 0, 0});
    const std::string label = path + " line " + std::to_string(count);
    CHECK(tkm::header_encode([&] {
            tkm::HeaderInfo info{};
            for (int k = 0; k < tkm::kHdrInfo; k++) info[k] = tx[k];
            return info;
          }()) == tx,
          label + ": model encoder differs from galois");
    if (galois_failed) {
      failed++;
      CHECK(res.cause == tkm::kCauseHeader && res.fixed == 0, label + ": galois fails, model " +
                                                                  std::to_string(res.cause));
    } else {
      miscorrected += decoded != tx;
      CHECK(res.cause != tkm::kCauseHeader && res.word == decoded, label + ": decode differs");
    }
  }
  std::fclose(in);
  CHECK(count > 0, path + ": no headers");
  std::printf("%s: %d headers, %d failed and %d miscorrected by galois, model agrees\n",
              path.c_str(), count, failed, miscorrected);
}

// Generated frames with hdr and hdrrx lines
void test_generated_headers(const std::string& path) {
  std::vector<tkm::FileFrame> frames;
  try {
    frames = tkm::read_frame_file(path);
  } catch (const std::exception& e) {
    fail(e.what());
    return;
  }
  CHECK(!frames.empty(), path + ": no frames");
  tkm::Model m;
  m.set_hdr_cfg(tkm::HdrCfg{1, 63, 0, 0});
  int decoded = 0;
  for (const auto& f : frames) {
    const std::string tag = path + " frame " + std::to_string(f.index);
    if (f.hdr.size() != 32 || f.hdr_rx.size() != 32) {
      fail(tag + ": no header lines");
      continue;
    }
    tkm::HeaderWord tx{};
    tkm::HeaderWord rx{};
    int errors = 0;
    for (int s = 0; s < 32; s++) {
      tx[s] = f.hdr[s];
      rx[s] = f.hdr_rx[s];
      errors += tx[s] != rx[s];
    }
    tkm::Profile p = file_profile(f);
    CHECK(tkm::header_encode(tkm::header_info(p)) == tx, tag + ": header differs from tk_header.py");
    const tkm::FrameOut out = m.frame(header_beats(rx, f.rx, 3));
    const tkm::Status st = tkm::unpack_status(out.status);
    if (errors > tkm::kHdrT) continue;
    CHECK(st.hdr_fixed == errors, tag + ": HDR_FIXED");
    CHECK(out.has_profile && out.prof.cap == p.cap, tag + ": applied cap");
    if (static_cast<int>(f.err.size()) <= p.cap && st.outcome == tkm::kOutCorrected) decoded++;
    if (static_cast<int>(f.err.size()) <= p.cap) {
      std::vector<uint8_t> info;
      for (int c = f.length - 1; c >= 0; c--) {
        for (int r = 0; r < f.rows; r++) {
          if (c >= f.length - f.dims[r]) info.push_back(f.cw[r][c]);
        }
      }
      tkm::FrameOut data = out;
      if (!data.beats.empty()) data.beats.erase(data.beats.begin());
      CHECK(unpack_info(data, info.size()) == info, tag + ": header frame data");
    }
  }
  std::printf("%s: %zu header frames, %d corrected\n", path.c_str(), frames.size(), decoded);
}

// =============================================================================
// Trial erasures
// =============================================================================
using TrialPairs = std::vector<std::pair<int, int>>;

bool contains_col(const std::vector<int>& cols, int c) {
  return std::find(cols.begin(), cols.end(), c) != cols.end();
}

int g_trial_flagged_candidates = 0;

tkm::Profile trial_profile(int rows, int length, std::vector<int> dims, int cap,
                           const TrialPairs& trials, int erasure_en = 0) {
  tkm::Profile p = make_profile(rows, length, dims, cap);
  p.erasure_en = erasure_en;
  p.trial.count = static_cast<int>(trials.size());
  for (size_t k = 0; k < trials.size(); k++) {
    p.trial.erase[k] = trials[k].first;
    p.trial.cap[k] = trials[k].second;
  }
  return p;
}

// A frame with flags and REL
struct TrialCase {
  FrameCase fc;
  Rows flags;
  Rows rel;
};

TrialCase make_trial_frame(const tkm::Profile& p) {
  TrialCase tc;
  tc.fc = make_frame(p);
  tc.flags.assign(p.rows, std::vector<uint8_t>(p.length, 0));
  tc.rel.assign(p.rows, std::vector<uint8_t>(p.length, tkm::kRelMax));
  return tc;
}

// Ideal: error symbols 0 or 1, the others 2 to 7. Uninformative: 0 to 7.
void draw_rel(TrialCase& tc, bool ideal) {
  for (size_t r = 0; r < tc.rel.size(); r++) {
    for (size_t c = 0; c < tc.rel[r].size(); c++) {
      const bool error = tc.fc.rx[r][c] != tc.fc.code[r][c];
      tc.rel[r][c] = static_cast<uint8_t>(!ideal ? uniform(0, 7) : error ? uniform(0, 1)
                                                                           : uniform(2, 7));
    }
  }
}

// Flags a column in the given rows and overwrites its symbols
void flag_column(TrialCase& tc, int c, const std::vector<int>& rows) {
  for (int r : rows) {
    tc.flags[r][c] = 1;
    tc.fc.rx[r][c] = any_symbol();
  }
}

tkm::FrameOut run_trial(tkm::Model& m, int id, const TrialCase& tc) {
  return m.frame(tkm::to_beats(tc.fc.rx, id, &tc.flags, &tc.rel));
}

// Information symbols of the egress, behind a header frame's profile beat
std::vector<uint8_t> egress_info(const tkm::FrameOut& out, size_t count) {
  tkm::FrameOut data;
  for (const tkm::OutBeat& beat : out.beats) {
    if (!beat.header) data.beats.push_back(beat);
  }
  return unpack_info(data, count);
}

bool decoded_to(const tkm::FrameOut& out, const FrameCase& fc) {
  const tkm::Status st = tkm::unpack_status(out.status);
  return (st.outcome == tkm::kOutCorrected || st.outcome == tkm::kOutClean) &&
         egress_info(out, fc.info_stream.size()) == fc.info_stream;
}

int g_trial_successes = 0;

// A declared success must be a codeword of every row code, within the applied
// radius in columns besides the flags and the trial's columns. Every record
// must count the flags and the trial's erasures in ERASURES. Returns true for
// a success.
bool check_trial_result(const tkm::FrameOut& out, const Rows& rx, const Rows& flags,
                        const std::string& label) {
  const tkm::Status st = tkm::unpack_status(out.status);
  const tkm::Profile& p = out.prof;
  if (!out.has_profile) {
    CHECK(st.trial == 0, label + ": TRIAL without a profile");
    return false;
  }
  const tkm::Erasures taken = tkm::capture_erasures(p, flags);
  const int e = st.trial ? p.trial.erase[st.trial - 1] : 0;
  CHECK(st.trial == out.trial && st.trial <= p.trial.count, label + ": TRIAL");
  CHECK(static_cast<int>(out.trial_cols.size()) == e, label + ": trial column count");
  CHECK(std::is_sorted(out.trial_cols.rbegin(), out.trial_cols.rend()), label + ": trial order");
  for (int c : out.trial_cols) {
    for (int r = 0; r < p.rows; r++) {
      CHECK(!contains_col(taken.cols[r], c), label + ": trial column with a flag");
    }
  }
  if (st.outcome == tkm::kOutFailed && st.cause == tkm::kCauseOverflow) {
    CHECK(st.trial == 0, label + ": overflow frame tried");
  } else if (st.outcome <= tkm::kOutFailed) {
    CHECK(st.erasures == taken.count + p.rows * e, label + ": ERASURES " +
                                                       std::to_string(st.erasures));
  }
  if (st.outcome != tkm::kOutCorrected && st.outcome != tkm::kOutClean) return false;

  // The correction the model reports, applied to the received frame
  Rows fixed = rx;
  CHECK(out.columns.size() <= static_cast<size_t>(tkm::kMaxTrialCol), label + ": column list size");
  CHECK(std::adjacent_find(out.columns.begin(), out.columns.end(), std::less_equal<int>()) ==
            out.columns.end(),
        label + ": column list order");
  for (size_t i = 0; i < out.columns.size(); i++) {
    for (int r = 0; r < p.rows; r++) fixed[r][out.columns[i]] ^= out.fixes[r][i];
  }
  for (int r = 0; r < p.rows && r < static_cast<int>(out.erased.size()); r++) {
    CHECK(out.erased[r] == taken.cols[r], label + ": erased list of row " + std::to_string(r));
    for (size_t k = 0; k < out.erased[r].size() && k < out.erasure_values[r].size(); k++) {
      fixed[r][out.erased[r][k]] ^= out.erasure_values[r][k];
    }
  }

  // Codewords, radius, counts and data
  for (int r = 0; r < p.rows; r++) {
    bool zero = true;
    for (uint8_t s : tkm::syndromes(fixed[r], p.dim[r])) zero = zero && s == 0;
    CHECK(zero, label + ": row " + std::to_string(r) + " of the success is no codeword");
  }
  int outside = 0;
  for (int c = 0; c < p.length; c++) {
    if (contains_col(out.trial_cols, c)) continue;
    bool hit = false;
    for (int r = 0; r < p.rows; r++) {
      hit = hit || (fixed[r][c] != rx[r][c] && !contains_col(taken.cols[r], c));
    }
    outside += hit;
  }
  const int radius = st.trial ? tkm::trial_frame_radius(p, st.trial, taken) : p.cap;
  CHECK(outside <= radius && outside == st.t,
        label + ": " + std::to_string(outside) + " columns outside the erasures, T " +
            std::to_string(st.t) + ", radius " + std::to_string(radius));
  CHECK(st.corrected == changed_symbols(fixed, rx), label + ": CORRECTED");
  std::vector<uint8_t> info;
  for (int c = p.length - 1; c >= 0; c--) {
    for (int r = 0; r < p.rows; r++) {
      if (c >= p.length - p.dim[r]) info.push_back(fixed[r][c]);
    }
  }
  CHECK(egress_info(out, info.size()) == info, label + ": egress data");
  g_trial_successes++;
  return true;
}

// The same frame through a model without trials, for pass 0's record
tkm::Status pass0_status(const tkm::Profile& p, const TrialCase& tc) {
  tkm::Model m;
  tkm::Profile plain = p;
  plain.trial = tkm::TrialCfg{};
  m.commit(0, plain);
  return tkm::unpack_status(run_trial(m, 0, tc).status);
}

// -----------------------------------------------------------------------------
// Rules, records and ranking
// -----------------------------------------------------------------------------
void test_trial_rules() {
  // Radii of the targets' trials
  const tkm::Profile l1 = trial_profile(1, 255, {223}, 16, {{8, 8}, {16, 4}, {24, 0}});
  const tkm::Profile l4 = trial_profile(4, 255, {223}, 25, {{8, 19}, {16, 12}, {24, 6}});
  const tkm::Profile l8 = trial_profile(8, 255, {223}, 28, {{8, 21}, {16, 14}, {24, 7}});
  CHECK(tkm::validate(l1) == 0 && tkm::validate(l4) == 0 && tkm::validate(l8) == 0,
        "trial targets refused");
  CHECK(tkm::trial_t_max(l1, 1) == 12 && tkm::trial_t_max(l1, 2) == 8 &&
            tkm::trial_t_max(l1, 3) == 4,
        "t_max at l = 1");
  CHECK(tkm::trial_t_max(l4, 1) == 19 && tkm::trial_t_max(l4, 2) == 12 &&
            tkm::trial_t_max(l4, 3) == 6,
        "t_max at l = 4");
  CHECK(tkm::trial_t_max(l8, 1) == 21 && tkm::trial_t_max(l8, 2) == 14 &&
            tkm::trial_t_max(l8, 3) == 7,
        "t_max at l = 8");
  CHECK(tkm::trial_radius(l1, 1) == 8 && tkm::trial_radius(l1, 3) == 0, "trial radius");

  // Each rule broken once
  struct Broken {
    const char* name;
    tkm::Profile p;
  };
  const Broken broken[] = {
      {"e_1 = 0", trial_profile(1, 255, {223}, 16, {{0, 8}})},
      {"e_2 = e_1", trial_profile(1, 255, {223}, 16, {{8, 8}, {8, 4}})},
      {"e_3 below e_2", trial_profile(4, 255, {223}, 25, {{8, 19}, {16, 12}, {12, 6}})},
      {"e_3 past 32 and N - K", trial_profile(1, 40, {8}, 16, {{8, 8}, {16, 4}, {33, 0}})},
      {"e_k past a row's N - K", trial_profile(2, 255, {223, 239}, 16, {{8, 8}, {17, 4}})},
      {"c_k (l + 1) past the sum", trial_profile(4, 255, {223}, 25, {{8, 20}})},
      {"c_k past the smallest row",
       trial_profile(2, 255, {223, 247}, 8, {{8, 1}})},
  };
  for (const Broken& b : broken) {
    CHECK(tkm::check_trials(b.p) == tkm::kReasonTrial, std::string("trial rule: ") + b.name);
    tkm::Profile plain = b.p;
    plain.trial = tkm::TrialCfg{};
    CHECK(tkm::validate(plain) == 0, std::string("trial rule base: ") + b.name);
    tkm::Model m;
    CHECK(m.commit(2, b.p) == tkm::kReasonTrial && !m.committed(2),
          std::string("trial rule commit: ") + b.name);
    tkm::Model bare(0x11d, tkm::Build{false, true});
    CHECK(bare.commit(2, b.p) == 0 && bare.profile(2).trial.count == 0,
          std::string("trial word in a build without erasures: ") + b.name);
  }
  CHECK(tkm::check_trials(trial_profile(2, 255, {223, 247}, 8, {{8, 0}})) == 0,
        "trial radius 0 on a row left without redundancy");
  CHECK(tkm::check_trials(trial_profile(1, 40, {8}, 16, {{8, 8}, {16, 4}, {32, 0}})) == 0,
        "e_3 = 32");
  tkm::Profile unused = trial_profile(1, 255, {223}, 16, {{8, 8}});
  unused.trial.erase[1] = 3;
  unused.trial.cap[2] = 40;
  CHECK(tkm::check_trials(unused) == 0, "fields of unused trials are not checked");

  // TRIAL in the status record
  tkm::Status st;
  st.trial = 3;
  st.hdr_fixed = 15;
  const uint64_t word = tkm::pack_status(st);
  CHECK(word >> 61 == 3 && ((word >> 57) & 0xf) == 15 && tkm::unpack_status(word).trial == 3,
        "TRIAL field");
  CHECK((tkm::pack_status(tkm::Status{}) >> 61) == 0, "TRIAL 0");

  // Causes that start a trial
  for (int cause = 0; cause < 16; cause++) {
    const bool want = cause == tkm::kCauseCapacity || cause == tkm::kCauseRadius ||
                      cause == tkm::kCauseEquation || cause == tkm::kCauseDegree ||
                      cause == tkm::kCauseBeyond || cause == tkm::kCauseRoots ||
                      cause == tkm::kCauseAmbiguous;
    CHECK(tkm::starts_trial(cause) == want, "starts_trial " + std::to_string(cause));
  }

  // HDR_TRIAL and REL in a build without erasures
  tkm::Model bare(0x11d, tkm::Build{false, true});
  bare.set_hdr_trial(l1.trial);
  CHECK(bare.hdr_trial().count == 0, "HDR_TRIAL without erasures");
  tkm::Model full;
  full.set_hdr_trial(l1.trial);
  CHECK(full.hdr_trial().count == 3, "HDR_TRIAL");
  full.reset();
  CHECK(full.hdr_trial().count == 0, "HDR_TRIAL after reset");
  tkm::InBeat beat;
  CHECK(std::all_of(beat.rel.begin(), beat.rel.end(), [](uint8_t v) { return v == 7; }),
        "REL default");
  Rows rx(3, std::vector<uint8_t>(50, 0));
  Rows rel(3, std::vector<uint8_t>(50, 0));
  for (auto& row : rel) {
    for (auto& v : row) v = static_cast<uint8_t>(uniform(0, 7));
  }
  Rows back;
  Rows symbols;
  tkm::from_beats(tkm::to_beats(rx, 0, nullptr, &rel), 3, 50, &symbols, nullptr, &back);
  CHECK(back == rel, "REL through the beats");
}

void test_trial_selection() {
  tkm::TrialCfg cfg;
  cfg.count = 3;
  cfg.erase[0] = 2;
  cfg.erase[1] = 4;
  cfg.erase[2] = 6;

  // Every REL equal: stream order, highest columns first
  Rows rel(2, std::vector<uint8_t>(40, 5));
  std::vector<bool> all(40, true);
  tkm::TrialList list = tkm::select_trials(rel, all, 2, 40, cfg);
  CHECK(list.cols == std::vector<int>({39, 38, 37, 36, 35, 34}) &&
            list.level == std::vector<int>({1, 1, 2, 2, 3, 3}),
        "ranking of equal scores");
  CHECK(tkm::trial_columns(list, 2) == std::vector<int>({39, 38, 37, 36}), "trial 2 columns");

  // Ties across a trial's boundary: score 0 at 5 and 3 at 10, 20, 30, so
  // trial 1 (two columns) takes 5 and 30, and trial 2 adds 20 and 10
  rel[0][10] = rel[0][20] = rel[0][30] = 0;
  rel[1][10] = rel[1][20] = rel[1][30] = 3;
  rel[0][5] = 0;
  rel[1][5] = 0;
  list = tkm::select_trials(rel, all, 2, 40, cfg);
  CHECK(tkm::trial_columns(list, 1) == std::vector<int>({30, 5}) &&
            tkm::trial_columns(list, 2) == std::vector<int>({30, 20, 10, 5}),
        "ties across the trial 1 boundary");

  // Flagged columns are no candidates, and taken stops at the candidates
  std::vector<bool> few(40, false);
  few[3] = few[17] = few[29] = true;
  list = tkm::select_trials(rel, few, 2, 40, cfg);
  CHECK(list.taken[0] == 2 && list.taken[1] == 3 && list.taken[2] == 3 &&
            list.cols == std::vector<int>({29, 17, 3}),
        "fewer candidates");

  // Random REL against a plain sort
  for (int iter = 0; iter < 200; iter++) {
    const int l = uniform(1, 8);
    const int n = uniform(32, 255);
    Rows r(l, std::vector<uint8_t>(n));
    for (auto& row : r) {
      for (auto& v : row) v = static_cast<uint8_t>(uniform(0, 7) & uniform(0, 7));
    }
    std::vector<bool> cand(n);
    for (int c = 0; c < n; c++) cand[c] = uniform(0, 9) != 0;
    tkm::TrialCfg random_cfg;
    random_cfg.count = uniform(1, 3);
    int e = 0;
    for (int k = 0; k < random_cfg.count; k++) random_cfg.erase[k] = e = uniform(e + 1, e + 11);
    const tkm::TrialList got = tkm::select_trials(r, cand, l, n, random_cfg);
    std::vector<std::pair<int, int>> order;
    for (int c = n - 1; c >= 0; c--) {
      if (!cand[c]) continue;
      int score = 0;
      for (int row = 0; row < l; row++) score += r[row][c];
      order.emplace_back(score, -c);
    }
    std::sort(order.begin(), order.end());
    for (int k = 1; k <= random_cfg.count; k++) {
      std::vector<int> want;
      for (int i = 0; i < random_cfg.erase[k - 1] && i < static_cast<int>(order.size()); i++) {
        want.push_back(-order[i].second);
      }
      std::sort(want.rbegin(), want.rend());
      CHECK(tkm::trial_columns(got, k) == want && got.taken[k - 1] == static_cast<int>(want.size()),
            "random ranking, trial " + std::to_string(k));
    }
  }
}

// -----------------------------------------------------------------------------
// Directed frames
// -----------------------------------------------------------------------------
// l = 4, RS(255,223), cap 25: four flagged error columns and 23 unflagged
// error columns of REL 0 or 1. Pass 0 finds L = 23 and fails the equation
// count, trial 1 erases 8 of them and decodes 15.
void test_trial_equations() {
  const tkm::Profile p = trial_profile(4, 255, {223}, 25, {{8, 19}, {16, 12}, {24, 6}}, 1);
  int decoded = 0;
  for (int iter = 0; iter < 20; iter++) {
    const std::string label = "equations frame " + std::to_string(iter);
    tkm::Model m;
    CHECK(m.commit(1, p) == 0, label + ": commit");
    TrialCase tc = make_trial_frame(p);
    const std::vector<int> cols = distinct_columns(27, 0, 254);
    std::vector<int> flagged(cols.begin(), cols.begin() + 4);
    std::vector<int> rest(cols.begin() + 4, cols.end());
    add_errors(tc.fc, rest, all_rows(4));
    for (int c : flagged) flag_column(tc, c, all_rows(4));
    draw_rel(tc, true);
    for (int c : flagged) {
      for (int r = 0; r < 4; r++) tc.rel[r][c] = 0;
    }
    const tkm::Status first = pass0_status(p, tc);
    CHECK(first.outcome == tkm::kOutFailed && first.cause == tkm::kCauseEquation && first.t == 23,
          label + ": pass 0 cause " + std::to_string(first.cause) + " T " +
              std::to_string(first.t));
    const tkm::FrameOut out = run_trial(m, 1, tc);
    const tkm::Status st = tkm::unpack_status(out.status);
    check_trial_result(out, tc.fc.rx, tc.flags, label);
    CHECK(st.outcome == tkm::kOutCorrected && st.trial == 1 && st.t == 15 &&
              st.erasures == 16 + 32 && decoded_to(out, tc.fc),
          label + ": trial 1, outcome " + std::to_string(st.outcome) + " TRIAL " +
              std::to_string(st.trial));
    decoded += decoded_to(out, tc.fc);
  }
  std::printf("trial frames of the equation count: %d of 20 decoded by trial 1\n", decoded);
}

// One frame per cause of pass 0 that starts a trial. Capacity needs a
// sequence past 32 symbols, so no frame reaches it and starts_trial alone
// covers it.
void test_trial_causes() {
  struct Case {
    const char* name;
    int cause;
    tkm::Profile p;
    int t;
    bool proportional;
    int want_trial;
  };
  const Case cases[] = {
      {"radius", tkm::kCauseRadius, trial_profile(1, 255, {223}, 8, {{8, 8}}), 12, false, 1},
      {"roots", tkm::kCauseRoots,
       trial_profile(1, 255, {223}, 16, {{8, 8}, {16, 4}, {24, 0}}), 20, false, 2},
      {"degree", tkm::kCauseDegree,
       trial_profile(1, 255, {223}, 16, {{8, 8}, {16, 4}, {24, 0}}), 20, false, 2},
      {"beyond", tkm::kCauseBeyond,
       trial_profile(1, 200, {168}, 16, {{8, 8}, {16, 4}, {24, 0}}), 20, false, 2},
      {"ambiguous", tkm::kCauseAmbiguous, trial_profile(2, 255, {252}, 2, {{1, 1}}), 2, true, 1},
  };
  for (const Case& cs : cases) {
    const std::string label = std::string("trial after ") + cs.name;
    int tries = 0;
    bool found = false;
    for (; tries < 40000 && !found; tries++) {
      TrialCase tc = make_trial_frame(cs.p);
      const std::vector<int> cols = distinct_columns(cs.t, 0, cs.p.length - 1);
      if (cs.proportional) {
        const uint8_t factor = nonzero_symbol();
        for (int c : cols) {
          const uint8_t v = nonzero_symbol();
          tc.fc.rx[0][c] ^= v;
          tc.fc.rx[1][c] ^= tkm::gf_mul(v, factor);
        }
      } else {
        add_errors(tc.fc, cols, all_rows(cs.p.rows));
      }
      draw_rel(tc, true);
      const tkm::Status first = pass0_status(cs.p, tc);
      if (first.outcome != tkm::kOutFailed || first.cause != cs.cause) continue;
      found = true;
      tkm::Model m;
      CHECK(m.commit(0, cs.p) == 0, label + ": commit");
      const tkm::FrameOut out = run_trial(m, 0, tc);
      const tkm::Status st = tkm::unpack_status(out.status);
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      CHECK(st.outcome == tkm::kOutCorrected && st.trial == cs.want_trial &&
                decoded_to(out, tc.fc),
            label + ": outcome " + std::to_string(st.outcome) + " cause " +
                std::to_string(st.cause) + " TRIAL " + std::to_string(st.trial));
    }
    CHECK(found, label + ": no frame with that cause in " + std::to_string(tries) + " tries");
    std::printf("trial after pass 0 %s: frame found in %d tries\n", cs.name, tries);
  }
}

void test_trial_corners() {
  // A trial that does not fit one row: row 1 has N - K = 16 and two flags,
  // so trial 2 (16 columns) never runs and trial 1 is the last
  {
    const tkm::Profile p = trial_profile(2, 255, {223, 239}, 16, {{4, 12}, {16, 0}}, 1);
    for (int iter = 0; iter < 10; iter++) {
      const std::string label = "trial past a row " + std::to_string(iter);
      tkm::Model m;
      CHECK(m.commit(0, p) == 0, label + ": commit");
      TrialCase tc = make_trial_frame(p);
      const std::vector<int> cols = distinct_columns(27, 0, 254);
      add_errors(tc.fc, std::vector<int>(cols.begin(), cols.begin() + 25), all_rows(2));
      flag_column(tc, cols[25], {1});
      flag_column(tc, cols[26], {1});
      draw_rel(tc, true);
      const tkm::FrameOut out = run_trial(m, 0, tc);
      const tkm::Status st = tkm::unpack_status(out.status);
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      CHECK(st.outcome == tkm::kOutFailed && st.trial == 1 && tkm::starts_trial(st.cause) &&
                st.erasures == 2 + 2 * 4,
            label + ": TRIAL " + std::to_string(st.trial) + " cause " + std::to_string(st.cause));

      // With 13 flags in row 1 even trial 1 does not fit
      TrialCase more = tc;
      int flags = 2;
      for (int c : distinct_columns(40, 0, 254)) {
        if (flags == 13 || more.flags[1][c]) continue;
        flag_column(more, c, {1});
        flags++;
      }
      const tkm::FrameOut none = run_trial(m, 0, more);
      const tkm::Status ns = tkm::unpack_status(none.status);
      check_trial_result(none, more.fc.rx, more.flags, label + " flagged");
      CHECK(ns.outcome == tkm::kOutFailed && ns.trial == 0 && ns.erasures == flags,
            label + ": no trial with " + std::to_string(flags) + " flags");
    }
  }

  // Fewer candidates than e_2: N = 40, each row flags its own 8 columns and
  // every symbol is in error, so trial 2 (16 columns) finds 8 candidates
  {
    const tkm::Profile p = trial_profile(4, 40, {8}, 25, {{8, 19}, {16, 12}}, 1);
    for (int iter = 0; iter < 10; iter++) {
      const std::string label = "trial short of candidates " + std::to_string(iter);
      tkm::Model m;
      CHECK(m.commit(0, p) == 0, label + ": commit");
      TrialCase tc = make_trial_frame(p);
      std::vector<int> cols = distinct_columns(40, 0, 39);
      std::shuffle(cols.begin(), cols.end(), rng);
      add_errors(tc.fc, cols, all_rows(4));
      for (int r = 0; r < 4; r++) {
        for (int i = 0; i < 8; i++) flag_column(tc, cols[8 * r + i], {r});
      }
      draw_rel(tc, true);
      const tkm::FrameOut out = run_trial(m, 0, tc);
      const tkm::Status st = tkm::unpack_status(out.status);
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      CHECK(st.outcome == tkm::kOutFailed && st.trial == 1 && tkm::starts_trial(st.cause) &&
                st.erasures == 32 + 4 * 8,
            label + ": TRIAL " + std::to_string(st.trial) + " cause " + std::to_string(st.cause));
    }
  }

  // f + e_2 = N - K: 8 flags, 22 unflagged errors, trial 2 erases the other
  // 24 columns with radius 0. Trial 1 keeps 2 t below 16 with its radius of
  // 8, because a trial (16, 4) between them would use all of the 8 symbols
  // left beside 24 erasures and miscorrect about one frame in 24.
  {
    const tkm::Profile p = trial_profile(1, 255, {223}, 16, {{8, 8}, {24, 0}}, 1);
    for (int iter = 0; iter < 10; iter++) {
      const std::string label = "trial filling the redundancy " + std::to_string(iter);
      tkm::Model m;
      CHECK(m.commit(0, p) == 0, label + ": commit");
      TrialCase tc = make_trial_frame(p);
      const std::vector<int> cols = distinct_columns(30, 0, 254);
      add_errors(tc.fc, std::vector<int>(cols.begin(), cols.begin() + 22), {0});
      for (int i = 22; i < 30; i++) flag_column(tc, cols[i], {0});
      draw_rel(tc, true);
      const tkm::FrameOut out = run_trial(m, 0, tc);
      const tkm::Status st = tkm::unpack_status(out.status);
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      CHECK(st.outcome == tkm::kOutCorrected && st.trial == 2 && st.t == 0 &&
                st.erasures == 32 && decoded_to(out, tc.fc),
            label + ": outcome " + std::to_string(st.outcome) + " TRIAL " +
                std::to_string(st.trial));
    }
  }

  // The radius of a trial counts the flags: row 0 has 16 flags, 18 error
  // columns in both rows. Trial 1 leaves row 0 eight syndromes, so the 10
  // columns it locates are past its radius of 8 (where the code's t_max of
  // trial 1 would allow 16 and the evaluator's errata check would end the
  // frame). Trial 2 fits and runs, and with no syndrome left in row 0 its
  // radius is 0.
  {
    const tkm::Profile p = trial_profile(2, 255, {223}, 21, {{8, 16}, {16, 10}}, 1);
    for (int iter = 0; iter < 10; iter++) {
      const std::string label = "trial radius with flags " + std::to_string(iter);
      tkm::Model m;
      CHECK(m.commit(0, p) == 0, label + ": commit");
      TrialCase tc = make_trial_frame(p);
      const std::vector<int> cols = distinct_columns(34, 0, 254);
      add_errors(tc.fc, std::vector<int>(cols.begin(), cols.begin() + 18), all_rows(2));
      for (int i = 18; i < 34; i++) flag_column(tc, cols[i], {0});
      draw_rel(tc, true);
      const tkm::Status first = pass0_status(p, tc);
      CHECK(first.outcome == tkm::kOutFailed && tkm::starts_trial(first.cause),
            label + ": pass 0 cause " + std::to_string(first.cause));
      const tkm::FrameOut out = run_trial(m, 0, tc);
      const tkm::Status st = tkm::unpack_status(out.status);
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      CHECK(st.outcome == tkm::kOutFailed && st.trial == 2 && st.cause == tkm::kCauseRadius &&
                st.erasures == 16 + 2 * 16,
            label + ": TRIAL " + std::to_string(st.trial) + " cause " + std::to_string(st.cause) +
                " T " + std::to_string(st.t));
    }
  }

  // Fast-path and overflow frames are never tried
  {
    const tkm::Profile p = trial_profile(2, 64, {40}, 8, {{4, 8}}, 1);
    tkm::Model m;
    CHECK(m.commit(0, p) == 0, "fast path: commit");
    TrialCase clean = make_trial_frame(p);
    for (int c : distinct_columns(5, 0, 63)) clean.flags[0][c] = 1;
    draw_rel(clean, false);
    const tkm::FrameOut out = run_trial(m, 0, clean);
    const tkm::Status st = tkm::unpack_status(out.status);
    check_trial_result(out, clean.fc.rx, clean.flags, "fast path");
    CHECK(st.outcome == tkm::kOutClean && st.trial == 0 && st.erasures == 5 &&
              out.trial_cols.empty(),
          "fast path: TRIAL " + std::to_string(st.trial));

    TrialCase over = make_trial_frame(p);
    add_errors(over.fc, distinct_columns(12, 0, 63), all_rows(2));
    for (int c : distinct_columns(25, 0, 63)) flag_column(over, c, {1});
    draw_rel(over, true);
    const tkm::FrameOut ov = run_trial(m, 0, over);
    const tkm::Status os = tkm::unpack_status(ov.status);
    check_trial_result(ov, over.fc.rx, over.flags, "overflow");
    CHECK(os.outcome == tkm::kOutFailed && os.cause == tkm::kCauseOverflow && os.trial == 0 &&
              os.erasures == 24,
          "overflow: TRIAL " + std::to_string(os.trial));
  }

  // Erasure enable off: flags are ignored, flagged columns stay candidates,
  // and ERASURES counts the trial's erasures
  {
    const tkm::Profile p = trial_profile(2, 255, {223}, 12, {{8, 16}}, 0);
    for (int iter = 0; iter < 10; iter++) {
      const std::string label = "trial without erasure enable " + std::to_string(iter);
      tkm::Model m;
      CHECK(m.commit(0, p) == 0, label + ": commit");
      TrialCase tc = make_trial_frame(p);
      const std::vector<int> cols = distinct_columns(18, 0, 254);
      add_errors(tc.fc, cols, all_rows(2));
      for (int i = 0; i < 6; i++) tc.flags[i % 2][cols[i]] = 1;
      draw_rel(tc, true);
      const tkm::FrameOut out = run_trial(m, 0, tc);
      const tkm::Status st = tkm::unpack_status(out.status);
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      int flagged_trial = 0;
      for (int i = 0; i < 6; i++) flagged_trial += contains_col(out.trial_cols, cols[i]);
      CHECK(st.outcome == tkm::kOutCorrected && st.trial == 1 && st.erasures == 16 &&
                decoded_to(out, tc.fc),
            label + ": outcome " + std::to_string(st.outcome) + " TRIAL " +
                std::to_string(st.trial) + " ERASURES " + std::to_string(st.erasures));
      g_trial_flagged_candidates += flagged_trial;
    }
  }

  // Heterogeneous rows: N - K of 32, 24 and 16, cap 10. Trial 2 decodes up to
  // 15 column errors, trial 3 up to 16.
  {
    const tkm::Profile p =
        trial_profile(3, 255, {223, 231, 239}, 10, {{4, 5}, {8, 7}, {12, 4}}, 1);
    CHECK(tkm::trial_t_max(p, 1) == 12 && tkm::trial_t_max(p, 2) == 8 &&
              tkm::trial_t_max(p, 3) == 4,
          "heterogeneous t_max");
    int later = 0;
    for (int iter = 0; iter < 60; iter++) {
      const std::string label = "heterogeneous trial " + std::to_string(iter);
      tkm::Model m;
      CHECK(m.commit(0, p) == 0, label + ": commit");
      TrialCase tc = make_trial_frame(p);
      const int t = uniform(11, 16);
      add_errors(tc.fc, distinct_columns(t, 0, 254), all_rows(3));
      for (int c : distinct_columns(2, 0, 254)) {
        if (tc.fc.rx[2][c] == tc.fc.code[2][c]) flag_column(tc, c, {0});
      }
      draw_rel(tc, true);
      const tkm::FrameOut out = run_trial(m, 0, tc);
      const tkm::Status st = tkm::unpack_status(out.status);
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      const int want = t <= 15 ? 2 : 3;
      CHECK(decoded_to(out, tc.fc) && st.trial >= want,
            label + ": t " + std::to_string(t) + " outcome " + std::to_string(st.outcome) +
                " TRIAL " + std::to_string(st.trial));
      later += st.trial > want;
    }
    std::printf("heterogeneous trial frames: 60, %d decoded by a later trial than the radius "
                "allows\n", later);
  }

  // Trial word 0 leaves every frame as pass 0 decodes it, whatever REL
  {
    tkm::Model with_rel;
    tkm::Model without;
    const tkm::Profile p = make_profile(3, 120, {100, 96, 104}, 6);
    with_rel.commit(0, p);
    without.commit(0, p);
    for (int iter = 0; iter < 100; iter++) {
      TrialCase tc = make_trial_frame(p);
      add_errors(tc.fc, distinct_columns(uniform(0, 10), 0, 119), all_rows(3));
      draw_rel(tc, false);
      const tkm::FrameOut a = run_trial(with_rel, 0, tc);
      const tkm::FrameOut b = without.frame(tkm::to_beats(tc.fc.rx, 0));
      CHECK(a.status == b.status && a.beats.size() == b.beats.size() && a.trial == 0,
            "trial word 0 with REL");
    }
  }
}

// Header frames take HDR_TRIAL, checked against the header's code
void test_trial_headers() {
  tkm::HdrCfg cfg;
  cfg.enable = 1;
  cfg.cap = 8;
  struct Word {
    const char* name;
    int rows;
    std::vector<int> dims;
    TrialPairs trials;
    bool runs;
  };
  const Word words[] = {
      {"valid", 1, {223}, {{8, 8}, {16, 4}, {24, 0}}, true},
      {"e_1 = 0", 1, {223}, {{0, 8}}, false},
      {"e_2 below e_1", 1, {223}, {{16, 8}, {8, 4}}, false},
      {"e_3 past 32 and N - K", 1, {223}, {{8, 8}, {16, 4}, {33, 0}}, false},
      {"e_k past N - K", 1, {233}, {{8, 7}, {16, 3}, {24, 0}}, false},
      {"c_k (l + 1) past the sum", 1, {223}, {{8, 13}}, false},
      {"c_k past N - K - e_k", 2, {223, 247}, {{8, 1}}, false},
  };
  for (const Word& w : words) {
    const std::string label = std::string("header frame, HDR_TRIAL ") + w.name;
    const tkm::Profile staged = trial_profile(w.rows, 255, w.dims, 8, w.trials);
    const tkm::HeaderWord word = tkm::header_encode(tkm::header_info(staged));
    tkm::Model m;
    m.set_hdr_cfg(cfg);
    m.set_hdr_trial(staged.trial);
    for (int iter = 0; iter < 5; iter++) {
      TrialCase tc = make_trial_frame(staged);
      add_errors(tc.fc, distinct_columns(12, 0, 254), all_rows(w.rows));
      draw_rel(tc, true);
      std::vector<tkm::InBeat> beats(tkm::kHdrBeats);
      for (int s = 0; s < tkm::kHdrLength; s++) {
        beats[s / tkm::kLanes].data[s % tkm::kLanes] = word[s];
      }
      beats[0].header = true;
      for (const tkm::InBeat& beat : tkm::to_beats(tc.fc.rx, 0, &tc.flags, &tc.rel)) {
        beats.push_back(beat);
      }
      const tkm::FrameOut out = m.frame(beats);
      const tkm::Status st = tkm::unpack_status(out.status);
      CHECK(st.header == 1 && out.has_profile &&
                out.prof.trial.count == (w.runs ? staged.trial.count : 0),
            label + ": applied trial word");
      check_trial_result(out, tc.fc.rx, tc.flags, label);
      if (w.runs) {
        CHECK(st.outcome == tkm::kOutCorrected && st.trial == 1 && st.erasures == 8 &&
                  decoded_to(out, tc.fc),
              label + ": TRIAL " + std::to_string(st.trial));
      } else {
        CHECK(st.outcome == tkm::kOutFailed && st.trial == 0 && st.erasures == 0,
              label + ": TRIAL " + std::to_string(st.trial));
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Generated frames with REL
// -----------------------------------------------------------------------------
int g_trial_file_frames = 0;
int g_trial_file_decoded = 0;
int g_trial_file_by_trial[tkm::kMaxTrials + 1] = {0, 0, 0, 0};

// The generator ranks the columns on its own; at l = 1 it also decodes each
// pass with reedsolo on the same erasures and radius
void test_generated_trials(const tkm::FileFrame& f, const std::string& path) {
  const std::string tag = path + " frame " + std::to_string(f.index);
  CHECK(!f.rel.empty(), tag + ": trials without rel lines");
  if (f.rel.empty()) return;
  tkm::Profile p;
  p.rows = f.rows;
  p.length = f.length;
  p.cap = f.cap;
  p.erasure_en = f.has_erasures;
  for (int r = 0; r < f.rows; r++) p.dim[r] = f.dims[r];
  p.trial.count = static_cast<int>(f.trial_erase.size());
  for (int k = 0; k < p.trial.count && k < tkm::kMaxTrials; k++) {
    p.trial.erase[k] = f.trial_erase[k];
    p.trial.cap[k] = f.trial_cap[k];
  }
  tkm::Model m;
  CHECK(m.commit(0, p) == 0, tag + ": trial profile refused");
  Rows flags(f.rows, std::vector<uint8_t>(f.length, 0));
  for (int r = 0; r < f.rows; r++) {
    for (int c : f.erased[r]) flags[r].at(c) = 1;
  }

  // Ranking against the generator's
  const tkm::Erasures taken = tkm::capture_erasures(p, flags);
  std::vector<bool> candidate(f.length, true);
  for (const auto& row : taken.cols) {
    for (int c : row) candidate[c] = false;
  }
  const tkm::TrialList list = tkm::select_trials(f.rel, candidate, f.rows, f.length, p.trial);
  for (int k = 1; k <= p.trial.count; k++) {
    CHECK(tkm::trial_columns(list, k) == f.trial_cols.at(k - 1),
          tag + ": trial " + std::to_string(k) + " columns differ from the generator's");
  }

  const tkm::FrameOut out = m.frame(tkm::to_beats(f.rx, 0, &flags, &f.rel));
  const tkm::Status st = tkm::unpack_status(out.status);
  const bool success = check_trial_result(out, f.rx, flags, tag);
  if (st.trial > 0) CHECK(out.trial_cols == f.trial_cols.at(st.trial - 1), tag + ": trial columns");
  g_trial_file_frames++;
  if (f.trial_decided < 0) return;

  // l = 1: the same schedule in reedsolo
  const std::string seen = ", model TRIAL " + std::to_string(st.trial) + " outcome " +
                           std::to_string(st.outcome) + " cause " + std::to_string(st.cause) +
                           ", reedsolo trial " + std::to_string(f.trial_decided) + " " +
                           (f.dec_ok[0] == 1 ? "ok" : "fail");
  CHECK(f.dec_ok[0] >= 0, tag + ": no reedsolo decode in the file");
  CHECK(st.trial == f.trial_decided && success == (f.dec_ok[0] == 1), tag + seen);
  if (success && f.dec_ok[0] == 1) {
    std::vector<uint8_t> info;
    for (int c = f.length - 1; c >= f.length - f.dims[0]; c--) info.push_back(f.dec[0][c]);
    CHECK(unpack_info(out, info.size()) == info, tag + ": model and reedsolo decode differently");
  }
  if (success) {
    g_trial_file_decoded++;
    g_trial_file_by_trial[st.trial]++;
  }
}

// -----------------------------------------------------------------------------
// Decode rates
// -----------------------------------------------------------------------------
struct Rate {
  int frames = 0;
  int decoded = 0;
  int miscorrected = 0;
  int by_trial[tkm::kMaxTrials + 1] = {0, 0, 0, 0};
};

// Frames of t random column errors in every row
Rate measure_rate(const tkm::Profile& p, int t, int frames, bool ideal) {
  tkm::Model m;
  m.commit(0, p);
  Rate rate;
  for (int i = 0; i < frames; i++) {
    TrialCase tc = make_trial_frame(p);
    add_errors(tc.fc, distinct_columns(t, 0, p.length - 1), all_rows(p.rows));
    draw_rel(tc, ideal);
    const tkm::FrameOut out = run_trial(m, 0, tc);
    const std::string label = "rate frame t " + std::to_string(t) + " #" + std::to_string(i);
    rate.frames++;
    if (!check_trial_result(out, tc.fc.rx, tc.flags, label)) continue;
    if (decoded_to(out, tc.fc)) {
      rate.decoded++;
      rate.by_trial[tkm::unpack_status(out.status).trial]++;
    } else {
      rate.miscorrected++;
    }
  }
  return rate;
}

// Decoded share of ideal-reliability frames per t against 99%, and
// miscorrections of uninformative frames against fewer than one in the
// frames run
bool measure_trials(int ideal_frames, int uninformative_frames,
                    const std::vector<int>& wide_l1, const std::vector<int>& wide_l4) {
  struct Setup {
    const char* name;
    tkm::Profile p;
    int lo, hi;
    std::vector<int> wide;
  };
  const Setup setups[] = {
      {"l = 1, RS(255,223), trials (8,8) (16,4) (24,0)",
       trial_profile(1, 255, {223}, 16, {{8, 8}, {16, 4}, {24, 0}}), 17, 24, wide_l1},
      {"l = 4, RS(255,223), cap 25, trials (8,19) (16,12) (24,6)",
       trial_profile(4, 255, {223}, 25, {{8, 19}, {16, 12}, {24, 6}}), 26, 30, wide_l4},
  };
  bool met = true;
  for (const Setup& s : setups) {
    std::printf("trial rates, %s, ideal reliability, %d frames per t\n", s.name, ideal_frames);
    std::printf("  %3s %9s %8s %8s %8s %8s %8s %6s\n", "t", "decoded", "share", "pass 0",
                "trial 1", "trial 2", "trial 3", "mis");
    for (int t = s.lo; t <= s.hi; t++) {
      const Rate r = measure_rate(s.p, t, ideal_frames, true);
      const double share = 100.0 * r.decoded / r.frames;
      std::printf("  %3d %9d %7.2f%% %8d %8d %8d %8d %6d\n", t, r.decoded, share, r.by_trial[0],
                  r.by_trial[1], r.by_trial[2], r.by_trial[3], r.miscorrected);
      if (100 * r.decoded < 99 * r.frames || r.miscorrected) {
        met = false;
        fail(std::string("trial rate below 99% or miscorrected: ") + s.name + ", t " +
             std::to_string(t));
      }
    }
    std::printf("trial miscorrections, %s, uninformative reliability, %d frames per t\n", s.name,
                uninformative_frames);
    std::printf("  %3s %9s %8s %6s\n", "t", "decoded", "by trial", "mis");
    for (int t : s.wide) {
      const Rate r = measure_rate(s.p, t, uninformative_frames, false);
      std::printf("  %3d %9d %8d %6d\n", t, r.decoded, r.decoded - r.by_trial[0],
                  r.miscorrected);
      if (r.miscorrected) {
        met = false;
        fail(std::string("trial miscorrection: ") + s.name + ", t " + std::to_string(t));
      }
    }
  }
  return met;
}

// Frames encoded by the model at random profiles, for the galois check
int write_encoded(const std::string& path) {
  tkm::Model m;
  std::vector<tkm::FileFrame> frames;
  for (int i = 0; i < 60; i++) {
    tkm::Profile p = random_encoder_profile();
    m.commit(0, p);
    int info_count = 0;
    for (int r = 0; r < p.rows; r++) info_count += p.dim[r];
    std::vector<uint8_t> info(info_count);
    for (auto& v : info) v = any_symbol();
    tkm::EncOut enc = m.encode_frame(info_beats(info, 0));
    tkm::FileFrame f;
    f.index = i;
    f.rows = p.rows;
    f.length = p.length;
    for (int r = 0; r < p.rows; r++) f.dims.push_back(p.dim[r]);
    tkm::from_beats(enc.beats, p.rows, p.length, &f.cw, nullptr);
    f.rx = f.cw;
    frames.push_back(f);
  }
  try {
    tkm::write_frame_file(path, frames);
  } catch (const std::exception& e) {
    std::printf("TEST model: FAIL %s\n", e.what());
    return 1;
  }
  std::printf("wrote %zu encoded frames to %s\n", frames.size(), path.c_str());
  return 0;
}

}  // namespace

// =============================================================================
// Main
// =============================================================================
int main(int argc, char** argv) {
  std::string name = "model";
  std::vector<std::string> files;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--write-encoded=", 0) == 0) return write_encoded(arg.substr(16));
    if (arg == "--measure-trials") {
      // The targets' frame counts, apart from the self-tests
      const bool met = measure_trials(1000, 20000, {25, 26, 27, 28, 29, 30, 31, 32},
                                      {26, 27, 28, 29, 30, 31, 32});
      std::printf("declared successes checked: %d\n", g_trial_successes);
      std::printf("TEST model-trials: %s\n", met && !g_failures ? "PASS" : "FAIL");
      return met && !g_failures ? 0 : 1;
    }
    files.push_back(arg);
  }
  try {
    test_field();
    test_synthesis();
    test_uniqueness();
    test_code();
    test_validate();
    test_frames();
    test_erasure_directed();
    test_erasure_random();
    test_erasure_zero();
    test_encoder();
    test_header_code();
    test_header_frames();
    test_header_encoder();
    test_trial_rules();
    test_trial_selection();
    test_trial_equations();
    test_trial_causes();
    test_trial_corners();
    test_trial_headers();
    measure_trials(200, 1000, {25, 28, 32}, {26, 29, 32});
    for (const auto& f : files) {
      if (f.rfind("--headers=", 0) == 0) {
        test_header_galois(f.substr(10));
      } else if (f.rfind("--header-frames=", 0) == 0) {
        test_generated_headers(f.substr(16));
      } else if (f.rfind("--beyond=", 0) == 0) {
        // Frames whose syndromes point beyond N must fail with that cause
        const std::string path = f.substr(9);
        std::vector<tkm::FileFrame> frames;
        try {
          frames = tkm::read_frame_file(path);
        } catch (const std::exception& e) {
          fail(e.what());
          continue;
        }
        CHECK(!frames.empty(), path + ": no frames");
        tkm::Model m;
        for (const auto& fr : frames) {
          CHECK(m.commit(0, file_profile(fr)) == 0, path + ": profile");
          tkm::Status st = tkm::unpack_status(m.frame(tkm::to_beats(fr.rx, 0)).status);
          CHECK(st.outcome == tkm::kOutFailed && st.cause == tkm::kCauseBeyond,
                path + ": beyond frame " + std::to_string(fr.index) + " cause " +
                    std::to_string(st.cause));
        }
      } else {
        test_generated(f);
      }
    }
  } catch (const std::exception& e) {
    fail(std::string("exception: ") + e.what());
  }
  std::printf("synthesis cases: %d\n", g_synth_cases);
  std::printf("uniqueness cases: %d unique, %d ambiguous\n", g_unique_cases, g_ambiguous_cases);
  std::printf("erasure rows: %d within the radius, %d outside where model and reedsolo agree, "
              "%d outside where only one decodes\n",
              g_rows_in_radius, g_rows_outside_agree, g_rows_outside_differ);
  std::printf("erasure frames: %d where every row spans the locator, %d beyond the rows' "
              "radius (%d of them rank-deficient)\n",
              g_frames_collaborative, g_frames_beyond, g_frames_beyond_rank);
  std::printf("trial frames from files: %d, %d decoded (pass 0 %d, trial 1 %d, trial 2 %d, "
              "trial 3 %d); declared successes checked: %d; flagged columns taken by a trial "
              "with erasure enable off: %d\n",
              g_trial_file_frames, g_trial_file_decoded, g_trial_file_by_trial[0],
              g_trial_file_by_trial[1], g_trial_file_by_trial[2], g_trial_file_by_trial[3],
              g_trial_successes, g_trial_flagged_candidates);
  if (g_failures) {
    std::printf("TEST %s: FAIL %d errors, first: %s\n", name.c_str(), g_failures,
                g_first_failure.c_str());
    return 1;
  }
  std::printf("TEST %s: PASS\n", name.c_str());
  return 0;
}
