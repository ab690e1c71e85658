// =============================================================================
// tk_model.cpp : reference model of the decoder
// =============================================================================
#include "tk_model.h"

#include <algorithm>
#include <stdexcept>

namespace tkm {

// =============================================================================
// GF(2^8)
// =============================================================================
namespace {

struct Field {
  unsigned poly = 0;
  uint8_t exp[512];
  int log[256];

  void build(unsigned field_poly) {
    poly = field_poly;
    unsigned value = 1;
    for (int e = 0; e < 255; e++) {
      exp[e] = static_cast<uint8_t>(value);
      exp[e + 255] = static_cast<uint8_t>(value);
      value <<= 1;
      if (value & 0x100) value ^= field_poly;
    }
    exp[510] = exp[0];
    exp[511] = exp[1];
    for (int i = 0; i < 256; i++) log[i] = -1;
    for (int e = 0; e < 255; e++) log[exp[e]] = e;
  }
};

Field& field() {
  static Field instance = [] {
    Field f;
    f.build(0x11d);
    return f;
  }();
  return instance;
}

}  // namespace

void gf_init(unsigned field_poly) {
  if (field().poly != field_poly) field().build(field_poly);
}

unsigned gf_field_poly() { return field().poly; }

uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  const Field& f = field();
  return f.exp[f.log[a] + f.log[b]];
}

uint8_t gf_inv(uint8_t a) {
  if (a == 0) return 0;
  const Field& f = field();
  return f.exp[(255 - f.log[a]) % 255];
}

uint8_t gf_alpha_pow(int e) {
  e %= 255;
  if (e < 0) e += 255;
  return field().exp[e];
}

int gf_log(uint8_t a) { return field().log[a]; }

uint8_t poly_eval(const std::vector<uint8_t>& poly, uint8_t x) {
  uint8_t acc = 0;
  for (size_t i = poly.size(); i-- > 0;) acc = gf_mul(acc, x) ^ poly[i];
  return acc;
}

// =============================================================================
// Profiles and status record
// =============================================================================
int validate(const Profile& p) {
  if (p.rows < 1 || p.rows > kMaxRows) return 1;
  if (p.length < kMinLength) return 2;
  int sum_parity = 0;
  int max_dim = 0;
  for (int r = 0; r < p.rows; r++) {
    if (p.dim[r] <= 0 || p.dim[r] >= p.length) return 3;
  }
  for (int r = 0; r < p.rows; r++) {
    if (p.length - p.dim[r] > kMaxParity) return 4;
    sum_parity += p.length - p.dim[r];
    max_dim = std::max(max_dim, p.dim[r]);
  }
  if (p.cap * (p.rows + 1) > sum_parity) return 5;
  if (p.cap > p.length - max_dim) return 6;
  if (p.policy == 3) return 7;
  return 0;
}

int frame_beats(int rows, int length) { return (rows * length + kLanes - 1) / kLanes; }

uint64_t pack_status(const Status& s) {
  uint64_t v = 0;
  v |= static_cast<uint64_t>(s.seq & 0xffff);
  v |= static_cast<uint64_t>(s.profile & 0xf) << 16;
  v |= static_cast<uint64_t>(s.outcome & 0x7) << 20;
  v |= static_cast<uint64_t>(s.cause & 0xf) << 24;
  v |= static_cast<uint64_t>(s.t & 0x3f) << 28;
  v |= static_cast<uint64_t>(s.erasures & 0x1ff) << 36;
  v |= static_cast<uint64_t>(s.corrected & 0x1ff) << 48;
  return v;
}

Status unpack_status(uint64_t v) {
  Status s;
  s.seq = static_cast<int>(v & 0xffff);
  s.profile = static_cast<int>((v >> 16) & 0xf);
  s.outcome = static_cast<int>((v >> 20) & 0x7);
  s.cause = static_cast<int>((v >> 24) & 0xf);
  s.t = static_cast<int>((v >> 28) & 0x3f);
  s.erasures = static_cast<int>((v >> 36) & 0x1ff);
  s.corrected = static_cast<int>((v >> 48) & 0x1ff);
  return s;
}

// =============================================================================
// Streams
// =============================================================================
std::vector<InBeat> to_beats(const std::vector<std::vector<uint8_t>>& rows, int profile,
                             const std::vector<std::vector<uint8_t>>* flags) {
  const int l = static_cast<int>(rows.size());
  const int n = l ? static_cast<int>(rows[0].size()) : 0;
  std::vector<InBeat> beats(frame_beats(l, n));
  for (int c = n - 1; c >= 0; c--) {
    for (int r = 0; r < l; r++) {
      const int s = (n - 1 - c) * l + r;
      InBeat& beat = beats[s / kLanes];
      beat.data[s % kLanes] = rows[r][c];
      if (flags && (*flags)[r][c]) beat.flags |= static_cast<uint16_t>(1u << (s % kLanes));
    }
  }
  for (InBeat& beat : beats) beat.profile = static_cast<uint8_t>(profile);
  if (!beats.empty()) beats.back().last = true;
  return beats;
}

void from_beats(const std::vector<InBeat>& beats, int rows, int length,
                std::vector<std::vector<uint8_t>>* symbols,
                std::vector<std::vector<uint8_t>>* flags) {
  symbols->assign(rows, std::vector<uint8_t>(length, 0));
  if (flags) flags->assign(rows, std::vector<uint8_t>(length, 0));
  for (int c = length - 1; c >= 0; c--) {
    for (int r = 0; r < rows; r++) {
      const int s = (length - 1 - c) * rows + r;
      const InBeat& beat = beats.at(s / kLanes);
      (*symbols)[r][c] = beat.data[s % kLanes];
      if (flags) (*flags)[r][c] = (beat.flags >> (s % kLanes)) & 1;
    }
  }
}

// =============================================================================
// Shift-register synthesis
// =============================================================================
SynthResult synthesize_order(const std::vector<std::vector<uint8_t>>& seqs,
                             const std::vector<int>& row_order) {
  const int l = static_cast<int>(seqs.size());
  int longest = 0;
  for (const auto& s : seqs) longest = std::max(longest, static_cast<int>(s.size()));

  // Connection polynomial, auxiliaries and their records
  std::vector<uint8_t> lambda(1, 1);
  int L = 0;
  std::vector<std::vector<uint8_t>> aux(l);
  std::vector<uint8_t> stored(l, 1);
  std::vector<int> position(l, -1);
  std::vector<int> excess(l, -1);
  SynthResult result;

  for (int tau = 0; tau < longest; tau++) {
    for (int r : row_order) {
      const std::vector<uint8_t>& s = seqs[r];
      const int n = tau - (longest - static_cast<int>(s.size()));
      if (n < 0 || n < L) continue;

      // Discrepancy
      uint8_t d = 0;
      for (int j = 0; j <= L && j < static_cast<int>(lambda.size()); j++) {
        d ^= gf_mul(lambda[j], s[n - j]);
      }
      if (d == 0) continue;

      // Update
      std::vector<uint8_t> next = lambda;
      const uint8_t scale = gf_mul(d, gf_inv(stored[r]));
      const int shift = n - position[r];
      if (!aux[r].empty()) {
        next.resize(std::max(next.size(), aux[r].size() + shift), 0);
        for (size_t j = 0; j < aux[r].size(); j++) next[j + shift] ^= gf_mul(scale, aux[r][j]);
      }

      // Length change
      if (n - excess[r] > L) {
        const int new_len = n - excess[r];
        aux[r] = lambda;
        stored[r] = d;
        position[r] = n;
        excess[r] = n - L;
        L = new_len;
        if (L > kMaxParity) {
          result.capacity = true;
          result.L = kCapacityLen;
          next.resize(kTaps, 0);
          result.lambda = next;
          return result;
        }
      }
      lambda = next;
    }
  }

  lambda.resize(std::max<size_t>(lambda.size(), L + 1), 0);
  for (size_t j = L + 1; j < lambda.size(); j++) {
    if (lambda[j] != 0) throw std::logic_error("synthesize: degree above L");
  }
  lambda.resize(L + 1);
  result.lambda = lambda;
  result.L = L;
  return result;
}

SynthResult synthesize(const std::vector<std::vector<uint8_t>>& seqs) {
  std::vector<int> order(seqs.size());
  for (size_t r = 0; r < seqs.size(); r++) order[r] = static_cast<int>(r);
  return synthesize_order(seqs, order);
}

bool generates(const std::vector<uint8_t>& lambda, int L,
               const std::vector<std::vector<uint8_t>>& seqs) {
  if (lambda.empty() || lambda[0] != 1) return false;
  for (size_t j = L + 1; j < lambda.size(); j++) {
    if (lambda[j] != 0) return false;
  }
  for (const auto& s : seqs) {
    for (int n = L; n < static_cast<int>(s.size()); n++) {
      uint8_t acc = 0;
      for (int j = 0; j <= L && j < static_cast<int>(lambda.size()); j++) {
        acc ^= gf_mul(lambda[j], s[n - j]);
      }
      if (acc != 0) return false;
    }
  }
  return true;
}

namespace {

// Solves rows of [a_1 .. a_L | b] over GF(2^8); free unknowns are 0
bool solve_linear(std::vector<std::vector<uint8_t>> m, int unknowns, std::vector<uint8_t>* x) {
  const int rows = static_cast<int>(m.size());
  std::vector<int> pivot_col;
  int rank = 0;
  for (int col = 0; col < unknowns && rank < rows; col++) {
    int pick = -1;
    for (int i = rank; i < rows; i++) {
      if (m[i][col]) {
        pick = i;
        break;
      }
    }
    if (pick < 0) continue;
    std::swap(m[rank], m[pick]);
    const uint8_t inv = gf_inv(m[rank][col]);
    for (int k = col; k <= unknowns; k++) m[rank][k] = gf_mul(m[rank][k], inv);
    for (int i = 0; i < rows; i++) {
      if (i == rank || m[i][col] == 0) continue;
      const uint8_t f = m[i][col];
      for (int k = col; k <= unknowns; k++) m[i][k] ^= gf_mul(f, m[rank][k]);
    }
    pivot_col.push_back(col);
    rank++;
  }
  for (int i = rank; i < rows; i++) {
    if (m[i][unknowns]) return false;
  }
  if (x) {
    x->assign(unknowns, 0);
    for (int i = 0; i < rank; i++) (*x)[pivot_col[i]] = m[i][unknowns];
  }
  return true;
}

}  // namespace

int shortest_lfsr_exhaustive(const std::vector<std::vector<uint8_t>>& seqs,
                             std::vector<uint8_t>* lambda) {
  int longest = 0;
  for (const auto& s : seqs) longest = std::max(longest, static_cast<int>(s.size()));
  for (int L = 0;; L++) {
    // Equation n of row r: sum_{j=1..L} Lambda_j s[n-j] = s[n]
    std::vector<std::vector<uint8_t>> m;
    for (const auto& s : seqs) {
      for (int n = L; n < static_cast<int>(s.size()); n++) {
        std::vector<uint8_t> eq(L + 1, 0);
        for (int j = 1; j <= L; j++) eq[j - 1] = s[n - j];
        eq[L] = s[n];
        m.push_back(eq);
      }
    }
    std::vector<uint8_t> x;
    if (solve_linear(m, L, &x)) {
      if (lambda) {
        lambda->assign(L + 1, 0);
        (*lambda)[0] = 1;
        for (int j = 1; j <= L; j++) (*lambda)[j] = x[j - 1];
      }
      return L;
    }
    if (L > longest) throw std::logic_error("exhaustive: no solution");
  }
}

// =============================================================================
// Code arithmetic
// =============================================================================
std::vector<uint8_t> syndromes(const std::vector<uint8_t>& row, int K) {
  const int n = static_cast<int>(row.size());
  std::vector<uint8_t> syn(std::max(0, n - K), 0);
  for (int i = 0; i < n - K; i++) {
    const uint8_t x = gf_alpha_pow(K + i);
    syn[i] = poly_eval(row, x);
  }
  return syn;
}

std::vector<uint8_t> error_values(const std::vector<uint8_t>& syn, int K,
                                  const std::vector<uint8_t>& lambda,
                                  const std::vector<int>& cols) {
  const size_t len = syn.size();

  // Omega = S * Lambda mod x^len
  std::vector<uint8_t> omega(len, 0);
  for (size_t i = 0; i < len; i++) {
    for (size_t j = 0; j < lambda.size() && i + j < len; j++) {
      omega[i + j] ^= gf_mul(syn[i], lambda[j]);
    }
  }

  // Formal derivative
  std::vector<uint8_t> derivative(lambda.size() > 1 ? lambda.size() - 1 : 1, 0);
  for (size_t j = 1; j < lambda.size(); j += 2) derivative[j - 1] = lambda[j];

  std::vector<uint8_t> values;
  for (int c : cols) {
    const uint8_t x_inv = gf_alpha_pow(-c);
    const uint8_t num = poly_eval(omega, x_inv);
    const uint8_t den = poly_eval(derivative, x_inv);
    if (den == 0) {
      values.push_back(0);
      continue;
    }
    const uint8_t scale = gf_alpha_pow(c * (1 - K));
    values.push_back(gf_mul(scale, gf_mul(num, gf_inv(den))));
  }
  return values;
}

std::vector<uint8_t> encode(const std::vector<uint8_t>& info, int N, int K) {
  const int parity = N - K;

  // Generator, product of (x - alpha^j) for j = K .. N-1
  std::vector<uint8_t> gen(1, 1);
  for (int j = K; j < N; j++) {
    std::vector<uint8_t> next(gen.size() + 1, 0);
    const uint8_t root = gf_alpha_pow(j);
    for (size_t i = 0; i < gen.size(); i++) {
      next[i + 1] ^= gen[i];
      next[i] ^= gf_mul(gen[i], root);
    }
    gen = next;
  }

  // Remainder of the shifted information
  std::vector<uint8_t> row(N, 0);
  for (int i = 0; i < K; i++) row[N - 1 - i] = info.at(i);
  std::vector<uint8_t> rem = row;
  for (int deg = N - 1; deg >= parity; deg--) {
    const uint8_t lead = rem[deg];
    if (!lead) continue;
    for (int i = 0; i <= parity; i++) rem[deg - parity + i] ^= gf_mul(lead, gen[i]);
  }
  for (int c = 0; c < parity; c++) row[c] = rem[c];
  return row;
}

// =============================================================================
// Validity
// =============================================================================
int check_locator(const Profile& prof, const SynthResult& synth, std::vector<int>* located) {
  if (located) located->clear();
  if (synth.capacity) return kCauseCapacity;

  const int L = synth.L;
  if (L > prof.cap) return kCauseRadius;

  int equations = 0;
  for (int r = 0; r < prof.rows; r++) {
    equations += std::max(0, prof.length - prof.dim[r] - L);
  }
  if (equations < L) return kCauseEquation;

  if (static_cast<int>(synth.lambda.size()) <= L || synth.lambda[L] == 0) return kCauseDegree;

  for (int c = kMaxLength - 1; c >= prof.length; c--) {
    if (poly_eval(synth.lambda, gf_alpha_pow(-c)) == 0) return kCauseBeyond;
  }

  std::vector<int> roots;
  for (int c = prof.length - 1; c >= 0; c--) {
    if (poly_eval(synth.lambda, gf_alpha_pow(-c)) == 0) roots.push_back(c);
  }
  if (static_cast<int>(roots.size()) != L) return kCauseRoots;
  if (located) *located = roots;

  for (int r = 0; r < prof.rows; r++) {
    if (L > prof.length - prof.dim[r]) return kCauseErrata;
  }
  return kCauseNone;
}

Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn) {
  Decision out;
  bool fast = true;
  for (int r = 0; r < prof.rows; r++) {
    for (uint8_t s : syn[r]) fast = fast && s == 0;
  }
  if (fast) {
    out.synth.lambda.assign(1, 1);
    return out;
  }

  std::vector<std::vector<uint8_t>> seqs(syn.begin(), syn.begin() + prof.rows);
  out.synth = synthesize(seqs);
  out.t = out.synth.L;
  out.cause = check_locator(prof, out.synth, &out.located);

  if (out.cause == kCauseNone) {
    out.values.assign(prof.rows, {});
    for (int r = 0; r < prof.rows; r++) {
      out.values[r] = error_values(syn[r], prof.dim[r], out.synth.lambda, out.located);
    }
    for (size_t i = 0; i < out.located.size(); i++) {
      bool all_zero = true;
      for (int r = 0; r < prof.rows; r++) {
        if (out.values[r][i]) {
          all_zero = false;
          out.corrected++;
        }
      }
      if (all_zero) out.cause = kCauseZero;
    }
  }

  if (out.cause != kCauseNone) {
    out.outcome = kOutFailed;
    out.corrected = 0;
  } else {
    out.outcome = kOutCorrected;
  }
  return out;
}

// =============================================================================
// Decoder model
// =============================================================================
Model::Model(unsigned field_poly) {
  gf_init(field_poly);
  reset();
}

void Model::reset() {
  profiles_.fill(Profile{});
  valid_.fill(false);
  seq_ = 0;
}

int Model::commit(int id, const Profile& p) {
  if (id < 0 || id >= kProfiles) return -1;
  const int reason = validate(p);
  if (reason == 0) {
    profiles_[id] = p;
    valid_[id] = true;
  }
  return reason;
}

bool Model::committed(int id) const { return id >= 0 && id < kProfiles && valid_[id]; }

const Profile& Model::profile(int id) const { return profiles_.at(id); }

FrameOut Model::frame(const std::vector<InBeat>& beats) {
  FrameOut out;
  Status st;
  st.seq = seq_;
  seq_ = (seq_ + 1) & 0xffff;
  out.lambda.assign(1, 1);

  int count = static_cast<int>(beats.size());
  for (int i = 0; i < static_cast<int>(beats.size()); i++) {
    if (beats[i].last) {
      count = i + 1;
      break;
    }
  }

  // Ingress verdict
  st.profile = beats.empty() ? 0 : (beats[0].profile & 0xf);
  if (!committed(st.profile)) {
    st.outcome = kOutProfile;
    out.status = pack_status(st);
    return out;
  }
  const Profile& prof = profiles_[st.profile];
  const int expected = frame_beats(prof.rows, prof.length);
  if (count < expected || count > expected) {
    st.outcome = count < expected ? kOutShort : kOutLong;
    out.status = pack_status(st);
    return out;
  }

  // Decode
  std::vector<std::vector<uint8_t>> rows;
  std::vector<std::vector<uint8_t>> flags;
  from_beats(beats, prof.rows, prof.length, &rows, &flags);
  std::vector<std::vector<uint8_t>> syn(prof.rows);
  for (int r = 0; r < prof.rows; r++) syn[r] = syndromes(rows[r], prof.dim[r]);
  Decision dec = decide(prof, syn);

  st.outcome = dec.outcome;
  st.cause = dec.cause;
  st.t = dec.t;
  st.corrected = dec.corrected;
  out.status = pack_status(st);
  out.lambda = dec.synth.lambda;
  out.L = dec.synth.L;
  out.capacity = dec.synth.capacity;
  out.located = dec.located;

  if (dec.outcome == kOutCorrected) {
    for (int r = 0; r < prof.rows; r++) {
      for (size_t i = 0; i < dec.located.size(); i++) rows[r][dec.located[i]] ^= dec.values[r][i];
    }
  }
  const bool failed = dec.outcome == kOutFailed;
  if (failed && prof.policy == kPolicyDrop) return out;

  // Information symbols in stream order
  std::vector<uint8_t> info;
  std::vector<uint8_t> info_flags;
  for (int c = prof.length - 1; c >= 0; c--) {
    for (int r = 0; r < prof.rows; r++) {
      if (c < prof.length - prof.dim[r]) continue;
      info.push_back(rows[r][c]);
      info_flags.push_back(failed ? flags[r][c] : 0);
    }
  }
  const int out_beats = static_cast<int>((info.size() + kLanes - 1) / kLanes);
  out.beats.resize(out_beats);
  for (size_t i = 0; i < info.size(); i++) {
    OutBeat& beat = out.beats[i / kLanes];
    beat.data[i % kLanes] = info[i];
    if (info_flags[i]) beat.flags |= static_cast<uint16_t>(1u << (i % kLanes));
  }
  for (OutBeat& beat : out.beats) beat.mark = failed && prof.policy == kPolicyMarked;
  if (!out.beats.empty()) out.beats.back().last = true;
  return out;
}

}  // namespace tkm
