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
  return check_trials(p);
}

int check_trials(const Profile& p) {
  const TrialCfg& cfg = p.trial;
  if (cfg.count < 0 || cfg.count > kMaxTrials) return kReasonTrial;
  for (int k = 1; k <= cfg.count; k++) {
    const int erase = cfg.erase[k - 1];
    const int below = k > 1 ? cfg.erase[k - 2] : 0;
    if (erase <= below || erase > kMaxTrialCol) return kReasonTrial;
    int sum = 0;
    int smallest = kMaxParity;
    for (int r = 0; r < p.rows; r++) {
      const int left = p.length - p.dim[r] - erase;
      if (left < 0) return kReasonTrial;
      sum += left;
      smallest = std::min(smallest, left);
    }
    const int cap = cfg.cap[k - 1];
    if (cap < 0 || cap * (p.rows + 1) > sum || cap > smallest) return kReasonTrial;
  }
  return 0;
}

int trial_t_max(const Profile& p, int k) {
  const int erase = p.trial.erase[k - 1];
  int sum = 0;
  int smallest = kMaxParity;
  for (int r = 0; r < p.rows; r++) {
    const int left = std::max(0, p.length - p.dim[r] - erase);
    sum += left;
    smallest = std::min(smallest, left);
  }
  return std::min(sum / (p.rows + 1), smallest);
}

int trial_radius(const Profile& p, int k) {
  return std::min(p.trial.cap[k - 1], trial_t_max(p, k));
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
  v |= static_cast<uint64_t>(s.header & 1) << 23;
  v |= static_cast<uint64_t>(s.hdr_fixed & 0xf) << 57;
  v |= static_cast<uint64_t>(s.trial & 0x3) << 61;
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
  s.header = static_cast<int>((v >> 23) & 1);
  s.hdr_fixed = static_cast<int>((v >> 57) & 0xf);
  s.trial = static_cast<int>((v >> 61) & 0x3);
  return s;
}

// =============================================================================
// Streams
// =============================================================================
std::vector<InBeat> to_beats(const std::vector<std::vector<uint8_t>>& rows, int profile,
                             const std::vector<std::vector<uint8_t>>* flags,
                             const std::vector<std::vector<uint8_t>>* rel) {
  const int l = static_cast<int>(rows.size());
  const int n = l ? static_cast<int>(rows[0].size()) : 0;
  std::vector<InBeat> beats(frame_beats(l, n));
  for (int c = n - 1; c >= 0; c--) {
    for (int r = 0; r < l; r++) {
      const int s = (n - 1 - c) * l + r;
      InBeat& beat = beats[s / kLanes];
      beat.data[s % kLanes] = rows[r][c];
      if (flags && (*flags)[r][c]) beat.flags |= static_cast<uint16_t>(1u << (s % kLanes));
      if (rel) beat.rel[s % kLanes] = static_cast<uint8_t>((*rel)[r][c] & kRelMax);
    }
  }
  for (InBeat& beat : beats) beat.profile = static_cast<uint8_t>(profile);
  if (!beats.empty()) beats.back().last = true;
  return beats;
}

void from_beats(const std::vector<InBeat>& beats, int rows, int length,
                std::vector<std::vector<uint8_t>>* symbols,
                std::vector<std::vector<uint8_t>>* flags,
                std::vector<std::vector<uint8_t>>* rel) {
  symbols->assign(rows, std::vector<uint8_t>(length, 0));
  if (flags) flags->assign(rows, std::vector<uint8_t>(length, 0));
  if (rel) rel->assign(rows, std::vector<uint8_t>(length, 0));
  for (int c = length - 1; c >= 0; c--) {
    for (int r = 0; r < rows; r++) {
      const int s = (length - 1 - c) * rows + r;
      const InBeat& beat = beats.at(s / kLanes);
      (*symbols)[r][c] = beat.data[s % kLanes];
      if (flags) (*flags)[r][c] = (beat.flags >> (s % kLanes)) & 1;
      if (rel) (*rel)[r][c] = beat.rel[s % kLanes] & kRelMax;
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
  int widest = -1;

  for (int tau = 0; tau < longest; tau++) {
    // Uniqueness, largest T - L_T at the start of each time
    widest = std::max(widest, tau - L);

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
  result.ambiguous = widest >= longest - L;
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

int stacked_rank(const std::vector<std::vector<uint8_t>>& seqs, int L) {
  if (L <= 0) return 0;
  std::vector<std::vector<uint8_t>> m;
  for (const auto& s : seqs) {
    for (int n = L; n < static_cast<int>(s.size()); n++) {
      std::vector<uint8_t> eq(L);
      for (int j = 1; j <= L; j++) eq[j - 1] = s[n - j];
      m.push_back(eq);
    }
  }
  const int rows = static_cast<int>(m.size());
  int rank = 0;
  for (int col = 0; col < L && rank < rows; col++) {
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
    for (int i = rank + 1; i < rows; i++) {
      if (m[i][col] == 0) continue;
      const uint8_t f = gf_mul(m[i][col], inv);
      for (int k = col; k < L; k++) m[i][k] ^= gf_mul(f, m[rank][k]);
    }
    rank++;
  }
  return rank;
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
// Erasures
// =============================================================================
std::vector<uint8_t> poly_mul(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  if (a.empty() || b.empty()) return {};
  std::vector<uint8_t> out(a.size() + b.size() - 1, 0);
  for (size_t i = 0; i < a.size(); i++) {
    if (!a[i]) continue;
    for (size_t j = 0; j < b.size(); j++) out[i + j] ^= gf_mul(a[i], b[j]);
  }
  return out;
}

std::vector<uint8_t> column_locator(const std::vector<int>& cols) {
  std::vector<uint8_t> psi(1, 1);
  for (int c : cols) psi = poly_mul(psi, {1, gf_alpha_pow(c)});
  return psi;
}

std::vector<uint8_t> modified_syndromes(const std::vector<uint8_t>& syn,
                                        const std::vector<int>& erased) {
  const int len = static_cast<int>(syn.size());
  const int e = static_cast<int>(erased.size());
  if (e >= len) return {};
  const std::vector<uint8_t> product = poly_mul(syn, column_locator(erased));
  return std::vector<uint8_t>(product.begin() + e, product.begin() + len);
}

Erasures capture_erasures(const Profile& prof, const Rows& flags, bool erasure_build) {
  Erasures out;
  out.cols.assign(prof.rows, {});
  if (!erasure_build || !prof.erasure_en) return out;
  for (int r = 0; r < prof.rows; r++) {
    for (int c = prof.length - 1; c >= 0; c--) {
      if (flags.at(r).at(c)) out.cols[r].push_back(c);
    }
    const int parity = prof.length - prof.dim[r];
    const int taken = static_cast<int>(out.cols[r].size());
    out.count += std::min(taken, parity);
    if (taken > parity) out.overflow = true;
  }
  return out;
}

std::vector<uint8_t> errata_locator(const std::vector<uint8_t>& lambda,
                                    const std::vector<int>& located,
                                    const std::vector<int>& erased) {
  std::vector<int> extra;
  for (int c : erased) {
    if (std::find(located.begin(), located.end(), c) == located.end()) extra.push_back(c);
  }
  return poly_mul(lambda, column_locator(extra));
}

namespace {

int degree(const std::vector<uint8_t>& p) {
  for (int i = static_cast<int>(p.size()) - 1; i >= 0; i--) {
    if (p[i]) return i;
  }
  return -1;
}

bool contains(const std::vector<int>& v, int x) { return std::find(v.begin(), v.end(), x) != v.end(); }

}  // namespace

bool errata_consistent(const std::vector<uint8_t>& syn, const std::vector<uint8_t>& gamma) {
  const std::vector<uint8_t> product = poly_mul(syn, gamma);
  for (int i = std::max(0, degree(gamma)); i < static_cast<int>(syn.size()); i++) {
    if (i < static_cast<int>(product.size()) && product[i]) return false;
  }
  return true;
}

// =============================================================================
// Validity
// =============================================================================
int check_locator(const Profile& prof, const SynthResult& synth, std::vector<int>* located,
                  const std::vector<std::vector<int>>* erased) {
  if (located) located->clear();
  auto erased_count = [&](int r) {
    return erased && r < static_cast<int>(erased->size()) ? static_cast<int>((*erased)[r].size()) : 0;
  };
  if (synth.capacity) return kCauseCapacity;

  const int L = synth.L;
  if (L > prof.cap) return kCauseRadius;

  int equations = 0;
  for (int r = 0; r < prof.rows; r++) {
    equations += std::max(0, prof.length - prof.dim[r] - erased_count(r) - L);
  }
  if (equations < L) return kCauseEquation;

  if (synth.ambiguous) return kCauseAmbiguous;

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
    int errata = erased_count(r);
    for (int c : roots) {
      if (!erased || !contains((*erased)[r], c)) errata++;
    }
    if (errata > prof.length - prof.dim[r]) return kCauseErrata;
  }
  return kCauseNone;
}

Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn) {
  Erasures none;
  none.cols.assign(prof.rows, {});
  return decide(prof, syn, none);
}

Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn,
                const Erasures& erasures) {
  Decision out;
  out.synth.lambda.assign(1, 1);
  out.erasures = erasures.count;
  if (erasures.overflow) {
    out.outcome = kOutFailed;
    out.cause = kCauseOverflow;
    return out;
  }

  bool fast = true;
  for (int r = 0; r < prof.rows; r++) {
    for (uint8_t s : syn[r]) fast = fast && s == 0;
  }
  if (fast) return out;

  // Synthesis on the modified syndromes
  out.erased.assign(prof.rows, {});
  out.seqs.assign(prof.rows, {});
  for (int r = 0; r < prof.rows; r++) {
    if (r < static_cast<int>(erasures.cols.size())) out.erased[r] = erasures.cols[r];
    out.seqs[r] = modified_syndromes(syn[r], out.erased[r]);
  }
  out.synth = synthesize(out.seqs);
  out.t = out.synth.L;
  out.cause = check_locator(prof, out.synth, &out.located, &out.erased);
  if (out.cause == kCauseNone) {
    evaluate(prof, syn, &out);
  } else {
    out.outcome = kOutFailed;
  }
  return out;
}

void evaluate(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn, Decision* dec) {
  Decision& out = *dec;
  out.erased.resize(prof.rows);
  out.corrected = 0;

  // Consistency, errata values and the zero check
  if (out.cause == kCauseNone) {
    out.values.assign(prof.rows, std::vector<uint8_t>(out.located.size(), 0));
    out.erasure_values.assign(prof.rows, {});
    std::vector<std::vector<uint8_t>> gammas(prof.rows);
    for (int r = 0; r < prof.rows && out.cause == kCauseNone; r++) {
      gammas[r] = errata_locator(out.synth.lambda, out.located, out.erased[r]);
      if (!errata_consistent(syn[r], gammas[r])) out.cause = kCauseConsistent;
    }
    for (int r = 0; r < prof.rows && out.cause == kCauseNone; r++) {
      const std::vector<uint8_t> fixes =
          error_values(syn[r], prof.dim[r], gammas[r], out.located);
      for (size_t i = 0; i < out.located.size(); i++) {
        if (!contains(out.erased[r], out.located[i])) out.values[r][i] = fixes[i];
      }
      out.erasure_values[r] = error_values(syn[r], prof.dim[r], gammas[r], out.erased[r]);
      for (uint8_t v : out.values[r]) out.corrected += v != 0;
      for (uint8_t v : out.erasure_values[r]) out.corrected += v != 0;
    }
    for (size_t i = 0; i < out.located.size() && out.cause == kCauseNone; i++) {
      bool all_zero = true;
      for (int r = 0; r < prof.rows; r++) {
        if (!contains(out.erased[r], out.located[i]) && out.values[r][i]) all_zero = false;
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
}

// =============================================================================
// Trials
// =============================================================================
bool starts_trial(int cause) {
  switch (cause) {
    case kCauseCapacity:
    case kCauseRadius:
    case kCauseEquation:
    case kCauseAmbiguous:
    case kCauseDegree:
    case kCauseBeyond:
    case kCauseRoots:
      return true;
    default:
      return false;
  }
}

bool trial_fits(const Profile& prof, const Erasures& erasures, const TrialList& list, int k) {
  if (k < 1 || k > std::min(prof.trial.count, kMaxTrials)) return false;
  const int erase = prof.trial.erase[k - 1];
  if (list.taken[k - 1] != erase) return false;
  for (int r = 0; r < prof.rows; r++) {
    const int flags = r < static_cast<int>(erasures.cols.size())
                          ? static_cast<int>(erasures.cols[r].size())
                          : 0;
    if (flags + erase > prof.length - prof.dim[r]) return false;
  }
  return true;
}

std::vector<int> trial_columns(const TrialList& list, int k) {
  std::vector<int> cols;
  for (size_t i = 0; i < list.cols.size(); i++) {
    if (list.level[i] >= 1 && list.level[i] <= k) cols.push_back(list.cols[i]);
  }
  return cols;
}

namespace {

// Column list of a corrected decision: located and trial columns, descending
void fill_columns(const Profile& prof, Decision* dec) {
  Decision& out = *dec;
  out.columns.clear();
  out.fixes.assign(prof.rows, {});
  if (out.outcome != kOutCorrected) return;
  out.columns = out.located;
  for (int c : out.trial_cols) {
    if (!contains(out.columns, c)) out.columns.push_back(c);
  }
  std::sort(out.columns.rbegin(), out.columns.rend());
  if (static_cast<int>(out.columns.size()) > kMaxTrialCol) {
    throw std::logic_error("decide: column list past 32 entries");
  }
  for (int r = 0; r < prof.rows; r++) {
    out.fixes[r].assign(out.columns.size(), 0);
    for (size_t i = 0; i < out.columns.size(); i++) {
      const int c = out.columns[i];
      const auto at = std::find(out.located.begin(), out.located.end(), c);
      if (at != out.located.end()) out.fixes[r][i] = out.values[r][at - out.located.begin()];
      if (!contains(out.trial_cols, c)) continue;
      const auto erased = std::find(out.erased[r].begin(), out.erased[r].end(), c);
      out.fixes[r][i] = out.erasure_values[r][erased - out.erased[r].begin()];
    }
  }
}

}  // namespace

int trial_frame_radius(const Profile& p, int k, const Erasures& erasures) {
  const int erase = p.trial.erase[k - 1];
  int sum = 0;
  int smallest = kMaxParity;
  for (int r = 0; r < p.rows; r++) {
    const int flags = r < static_cast<int>(erasures.cols.size())
                          ? static_cast<int>(erasures.cols[r].size()) : 0;
    const int left = std::max(0, p.length - p.dim[r] - flags - erase);
    sum += left;
    smallest = std::min(smallest, left);
  }
  return std::min(p.trial.cap[k - 1], std::min(sum / (p.rows + 1), smallest));
}

Decision decide_trial(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn,
                      const Erasures& erasures, const TrialList& list, int k) {
  Profile applied = prof;
  applied.cap = trial_frame_radius(prof, k, erasures);

  Decision out;
  out.synth.lambda.assign(1, 1);
  out.trial = k;
  out.trial_cols = trial_columns(list, k);
  out.erasures = erasures.count + prof.rows * static_cast<int>(out.trial_cols.size());

  // Flags, then the trial's columns, in every row
  out.erased.assign(prof.rows, {});
  out.seqs.assign(prof.rows, {});
  for (int r = 0; r < prof.rows; r++) {
    if (r < static_cast<int>(erasures.cols.size())) out.erased[r] = erasures.cols[r];
    out.erased[r].insert(out.erased[r].end(), out.trial_cols.begin(), out.trial_cols.end());
    out.seqs[r] = modified_syndromes(syn[r], out.erased[r]);
  }
  out.synth = synthesize(out.seqs);
  out.t = out.synth.L;
  out.cause = check_locator(applied, out.synth, &out.located, &out.erased);
  if (out.cause == kCauseNone) {
    evaluate(applied, syn, &out);
  } else {
    out.outcome = kOutFailed;
  }
  fill_columns(prof, &out);
  return out;
}

Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn,
                const Erasures& erasures, const TrialList& list) {
  Decision out = decide(prof, syn, erasures);
  fill_columns(prof, &out);
  for (int k = 1; out.outcome == kOutFailed && starts_trial(out.cause); k++) {
    if (!trial_fits(prof, erasures, list, k)) break;
    out = decide_trial(prof, syn, erasures, list, k);
  }
  return out;
}

// =============================================================================
// Encoder
// =============================================================================
std::vector<uint8_t> generator(int N, int K) {
  std::vector<uint8_t> gen(1, 1);
  for (int j = K; j < N; j++) gen = poly_mul(gen, {gf_alpha_pow(j), 1});
  return gen;
}

int gen_table_address(int profile, int row, int half) {
  return ((profile & 0xf) << 4) | ((row & 0x7) << 1) | (half & 1);
}

std::array<uint8_t, 16> gen_table_word(const Profile& prof, int row, int half) {
  std::array<uint8_t, 16> word{};
  const int parity = prof.length - prof.dim[row];
  const std::vector<uint8_t> gen = generator(prof.length, prof.dim[row]);
  for (int k = 0; k < 16; k++) {
    const int i = 16 * half + k;
    if (i < parity) word[k] = gen[i];
  }
  return word;
}

Rows encode_rows(const Profile& prof, const std::vector<uint8_t>& info) {
  Rows info_rows(prof.rows);
  size_t next = 0;
  for (int c = prof.length - 1; c >= 0; c--) {
    for (int r = 0; r < prof.rows; r++) {
      if (c < prof.length - prof.dim[r]) continue;
      info_rows[r].push_back(next < info.size() ? info[next] : 0);
      next++;
    }
  }
  Rows rows(prof.rows);
  for (int r = 0; r < prof.rows; r++) rows[r] = encode(info_rows[r], prof.length, prof.dim[r]);
  return rows;
}

std::vector<uint8_t> info_stream(const Profile& prof, const Rows& rows) {
  std::vector<uint8_t> info;
  for (int c = prof.length - 1; c >= 0; c--) {
    for (int r = 0; r < prof.rows; r++) {
      if (c >= prof.length - prof.dim[r]) info.push_back(rows[r][c]);
    }
  }
  return info;
}

// =============================================================================
// Header frames
// =============================================================================
uint32_t hdr_cfg_word(const HdrCfg& cfg) {
  uint32_t word = 0;
  word |= static_cast<uint32_t>(cfg.enable & 1);
  word |= static_cast<uint32_t>(cfg.cap & 0x3f) << 16;
  word |= static_cast<uint32_t>(cfg.erasure_en & 1) << 24;
  word |= static_cast<uint32_t>(cfg.policy & 3) << 25;
  return word;
}

HdrCfg hdr_cfg_of(uint32_t word) {
  HdrCfg cfg;
  cfg.enable = static_cast<int>(word & 1);
  cfg.cap = static_cast<int>((word >> 16) & 0x3f);
  cfg.erasure_en = static_cast<int>((word >> 24) & 1);
  cfg.policy = static_cast<int>((word >> 25) & 3);
  return cfg;
}

HeaderInfo header_info(int rows, int length, const std::array<int, kMaxRows>& fields,
                       int spare_low, int spare_top) {
  uint64_t packed = 0;
  for (int r = 0; r < kMaxRows; r++) packed |= static_cast<uint64_t>(fields[r] & 0x1f) << (5 * r);
  HeaderInfo info{};
  info[0] = static_cast<uint8_t>(((spare_low & 0x1f) << 3) | ((rows - 1) & 7));
  info[1] = static_cast<uint8_t>(length);
  for (int i = 0; i < 5; i++) info[2 + i] = static_cast<uint8_t>(packed >> (8 * i));
  info[7] = static_cast<uint8_t>(spare_top);
  return info;
}

HeaderInfo header_info(const Profile& prof) {
  std::array<int, kMaxRows> fields{};
  for (int r = 0; r < prof.rows && r < kMaxRows; r++) fields[r] = prof.length - prof.dim[r] - 1;
  return header_info(prof.rows, prof.length, fields);
}

HeaderWord header_encode(const HeaderInfo& info) {
  const std::vector<uint8_t> row =
      encode(std::vector<uint8_t>(info.begin(), info.end()), kHdrLength, kHdrInfo);
  HeaderWord word{};
  for (int s = 0; s < kHdrLength; s++) word[s] = row[kHdrLength - 1 - s];
  return word;
}

int applied_cap(int cfg_cap, const Profile& prof) {
  int sum = 0;
  int smallest = kMaxParity;
  for (int r = 0; r < prof.rows; r++) {
    sum += prof.length - prof.dim[r];
    smallest = std::min(smallest, prof.length - prof.dim[r]);
  }
  return std::min({cfg_cap, sum / (prof.rows + 1), smallest});
}

HeaderResult header_decode(const HeaderWord& received, const HdrCfg& cfg, bool erasure_build) {
  HeaderResult out;
  out.word = received;

  // Bounded-distance decode of one row, errors only
  std::vector<uint8_t> row(kHdrLength);
  for (int s = 0; s < kHdrLength; s++) row[kHdrLength - 1 - s] = received[s];
  const std::vector<uint8_t> syn = syndromes(row, kHdrInfo);
  bool clean = true;
  for (uint8_t v : syn) clean = clean && v == 0;
  if (!clean) {
    const SynthResult synth = synthesize({syn});
    const int L = synth.L;
    std::vector<int> roots;
    if (!synth.capacity && L <= kHdrT && static_cast<int>(synth.lambda.size()) > L &&
        synth.lambda[L] != 0) {
      for (int c = kHdrLength - 1; c >= 0; c--) {
        if (poly_eval(synth.lambda, gf_alpha_pow(-c)) == 0) roots.push_back(c);
      }
    }
    if (L == 0 || L > kHdrT || static_cast<int>(roots.size()) != L) {
      out.cause = kCauseHeader;
      return out;
    }
    const std::vector<uint8_t> values = error_values(syn, kHdrInfo, synth.lambda, roots);
    for (size_t i = 0; i < roots.size(); i++) row[roots[i]] ^= values[i];
    for (int s = 0; s < kHdrLength; s++) out.word[s] = row[kHdrLength - 1 - s];
    out.fixed = L;
  }

  // Fields and checks
  const HeaderWord& w = out.word;
  uint64_t packed = 0;
  for (int i = 0; i < 5; i++) packed |= static_cast<uint64_t>(w[2 + i]) << (8 * i);
  if ((w[0] >> 3) != 0 || w[7] != 0) {
    out.cause = kCauseSpare;
    return out;
  }
  Profile prof;
  prof.rows = (w[0] & 7) + 1;
  prof.length = w[1];
  if (prof.length < kMinLength) {
    out.cause = kCauseHdrLength;
    return out;
  }
  for (int r = 0; r < prof.rows; r++) {
    prof.dim[r] = prof.length - static_cast<int>((packed >> (5 * r)) & 0x1f) - 1;
    if (prof.dim[r] <= 0) {
      out.cause = kCauseHdrDim;
      return out;
    }
  }
  if (cfg.policy == 3) {
    out.cause = kCauseHdrPolicy;
    return out;
  }
  prof.cap = applied_cap(cfg.cap, prof);
  prof.erasure_en = erasure_build ? cfg.erasure_en : 0;
  prof.policy = cfg.policy;
  out.prof = prof;
  return out;
}

std::array<uint8_t, 16> header_beat_data(const Profile& prof) {
  uint32_t words[3] = {0, 0, 0};
  words[0] = static_cast<uint32_t>(prof.rows & 0xf) | static_cast<uint32_t>(prof.length & 0xff) << 8 |
             static_cast<uint32_t>(prof.cap & 0x3f) << 16 |
             static_cast<uint32_t>(prof.erasure_en & 1) << 24 |
             static_cast<uint32_t>(prof.policy & 3) << 25 | 0x80000000u;
  for (int r = 0; r < prof.rows && r < kMaxRows; r++) {
    words[1 + r / 4] |= static_cast<uint32_t>(prof.dim[r] & 0xff) << (8 * (r % 4));
  }
  std::array<uint8_t, 16> data{};
  for (int k = 0; k < 12; k++) data[k] = static_cast<uint8_t>(words[k / 4] >> (8 * (k % 4)));
  return data;
}

// =============================================================================
// Decoder model
// =============================================================================
Model::Model(unsigned field_poly, Build build) : build_(build) {
  gf_init(field_poly);
  reset();
}

void Model::reset() {
  profiles_.fill(Profile{});
  valid_.fill(false);
  hdr_cfg_ = HdrCfg{};
  hdr_trial_ = TrialCfg{};
  seq_ = 0;
  enc_frames_ = 0;
  enc_len_err_ = 0;
}

int Model::commit(int id, const Profile& p) {
  if (id < 0 || id >= kProfiles) return -1;
  Profile staged = p;
  if (!build_.erasure) staged.trial.count = 0;
  const int reason = validate(staged);
  if (reason == 0) {
    profiles_[id] = staged;
    if (!build_.erasure) profiles_[id].erasure_en = 0;
    valid_[id] = true;
  }
  return reason;
}

bool Model::committed(int id) const { return id >= 0 && id < kProfiles && valid_[id]; }

const Profile& Model::profile(int id) const { return profiles_.at(id); }

void Model::set_hdr_cfg(const HdrCfg& cfg) {
  hdr_cfg_ = cfg;
  if (!build_.erasure) hdr_cfg_.erasure_en = 0;
}

void Model::set_hdr_trial(const TrialCfg& cfg) { hdr_trial_ = build_.erasure ? cfg : TrialCfg{}; }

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
  if (!beats.empty() && beats[0].header) return header_frame(beats, count, st);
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
  out.has_profile = true;
  out.prof = prof;
  decode_data(prof, beats, &st, &out);
  return out;
}

FrameOut Model::header_frame(const std::vector<InBeat>& beats, int count, Status st) {
  FrameOut out;
  out.lambda.assign(1, 1);
  st.header = 1;
  const HdrCfg cfg = hdr_cfg_;
  const TrialCfg trial = hdr_trial_;
  if (!cfg.enable) {
    st.outcome = kOutProfile;
    out.status = pack_status(st);
    return out;
  }
  if (count < kHdrBeats) {
    st.outcome = kOutShort;
    out.status = pack_status(st);
    return out;
  }

  // Header. With tlast on beat 1 the whole header is in and corrected, so
  // the short record still counts the symbols it changed.
  HeaderWord received{};
  for (int s = 0; s < kHdrLength; s++) received[s] = beats[s / kLanes].data[s % kLanes];
  const HeaderResult hdr = header_decode(received, cfg, build_.erasure);
  st.hdr_fixed = hdr.fixed;
  if (count == kHdrBeats) {
    st.outcome = kOutShort;
    out.status = pack_status(st);
    return out;
  }
  if (hdr.cause != kCauseNone) {
    st.outcome = kOutHeader;
    st.cause = hdr.cause;
    out.status = pack_status(st);
    return out;
  }
  // A trial word that breaks a rule for the header's code runs no trial
  Profile prof = hdr.prof;
  prof.trial = trial;
  if (check_trials(prof) != 0) prof.trial = TrialCfg{};
  const int expected = frame_beats(prof.rows, prof.length);
  const int data_count = count - kHdrBeats;
  out.has_profile = true;
  out.prof = prof;
  if (data_count != expected) {
    st.outcome = data_count < expected ? kOutShort : kOutLong;
    out.status = pack_status(st);
    return out;
  }

  // Data beats as a committed-profile frame, then the profile beat ahead
  const std::vector<InBeat> data(beats.begin() + kHdrBeats, beats.begin() + count);
  decode_data(prof, data, &st, &out);
  if (!out.beats.empty()) {
    OutBeat head;
    head.data = header_beat_data(prof);
    head.mark = out.beats.front().mark;
    head.header = true;
    out.beats.insert(out.beats.begin(), head);
  }
  return out;
}

void Model::decode_data(const Profile& prof, const std::vector<InBeat>& beats, Status* status,
                        FrameOut* result) const {
  Status& st = *status;
  FrameOut& out = *result;

  // Decode
  std::vector<std::vector<uint8_t>> rows;
  std::vector<std::vector<uint8_t>> flags;
  std::vector<std::vector<uint8_t>> rel;
  from_beats(beats, prof.rows, prof.length, &rows, &flags, &rel);
  if (!build_.erasure) {
    for (auto& row : flags) std::fill(row.begin(), row.end(), 0);
  }
  std::vector<std::vector<uint8_t>> syn(prof.rows);
  for (int r = 0; r < prof.rows; r++) syn[r] = syndromes(rows[r], prof.dim[r]);
  const Erasures erasures = capture_erasures(prof, flags, build_.erasure);

  // Candidates: columns without a flag the decoder takes
  Profile applied = prof;
  if (!build_.erasure) applied.trial = TrialCfg{};
  std::vector<bool> candidate(prof.length, true);
  for (const auto& row : erasures.cols) {
    for (int c : row) candidate[c] = false;
  }
  const TrialList list = select_trials(rel, candidate, prof.rows, prof.length, applied.trial);
  Decision dec = decide(applied, syn, erasures, list);

  st.outcome = dec.outcome;
  st.cause = dec.cause;
  st.t = dec.t;
  st.corrected = dec.corrected;
  st.erasures = dec.erasures;
  st.trial = dec.trial;
  out.status = pack_status(st);
  out.lambda = dec.synth.lambda;
  out.L = dec.synth.L;
  out.capacity = dec.synth.capacity;
  out.ambiguous = dec.synth.ambiguous;
  out.located = dec.located;
  out.seqs = dec.seqs;
  out.trial = dec.trial;
  out.trial_cols = dec.trial_cols;
  out.columns = dec.columns;
  out.fixes = dec.fixes;

  // Row flags apart from the trial columns
  out.erased = dec.erased;
  out.erasure_values = dec.erasure_values;
  for (int r = 0; r < static_cast<int>(out.erased.size()); r++) {
    const size_t own = r < static_cast<int>(erasures.cols.size()) ? erasures.cols[r].size() : 0;
    out.erased[r].resize(std::min(own, out.erased[r].size()));
    if (r < static_cast<int>(out.erasure_values.size())) {
      out.erasure_values[r].resize(std::min(own, out.erasure_values[r].size()));
    }
  }

  // Fixes of the column list, then erasure values by the order of each
  // row's flags
  if (dec.outcome == kOutCorrected) {
    for (int r = 0; r < prof.rows; r++) {
      for (size_t i = 0; i < dec.columns.size(); i++) rows[r][dec.columns[i]] ^= dec.fixes[r][i];
    }
    std::vector<int> seen(prof.rows, 0);
    for (int c = prof.length - 1; c >= 0; c--) {
      for (int r = 0; r < prof.rows; r++) {
        if (!prof.erasure_en || !flags[r][c]) continue;
        const int k = seen[r]++;
        if (k < static_cast<int>(out.erasure_values[r].size())) {
          rows[r][c] ^= out.erasure_values[r][k];
        }
      }
    }
  }
  const bool failed = dec.outcome == kOutFailed;
  if (failed && prof.policy == kPolicyDrop) return;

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
}

EncOut Model::encode_frame(const std::vector<InBeat>& beats) {
  EncOut out;
  if (!build_.encoder || beats.empty()) return out;

  int count = static_cast<int>(beats.size());
  for (int i = 0; i < static_cast<int>(beats.size()); i++) {
    if (beats[i].last) {
      count = i + 1;
      break;
    }
  }

  // Length and profile checks
  const int id = beats[0].profile & 0xf;
  if (!committed(id)) {
    out.profile_error = true;
    out.length_error = true;
    enc_len_err_++;
    return out;
  }
  const Profile& prof = profiles_[id];
  int info_count = 0;
  for (int r = 0; r < prof.rows; r++) info_count += prof.dim[r];
  const int expected = (info_count + kLanes - 1) / kLanes;
  out.short_frame = count < expected;
  out.long_frame = count > expected;
  out.length_error = out.short_frame || out.long_frame;
  if (out.length_error) enc_len_err_++;

  // Missing beats are zero information
  std::vector<uint8_t> info(info_count, 0);
  for (int i = 0; i < info_count; i++) {
    const int beat = i / kLanes;
    if (beat < count) info[i] = beats[beat].data[i % kLanes];
  }
  out.beats = to_beats(encode_rows(prof, info), id);
  if (beats[0].header) {
    const HeaderWord word = header_encode(header_info(prof));
    std::vector<InBeat> head(kHdrBeats);
    for (int s = 0; s < kHdrLength; s++) head[s / kLanes].data[s % kLanes] = word[s];
    for (InBeat& beat : head) beat.profile = static_cast<uint8_t>(id);
    head[0].header = true;
    out.beats.insert(out.beats.begin(), head.begin(), head.end());
  }
  out.output = true;
  enc_frames_++;
  return out;
}

// -----------------------------------------------------------------------------
// Trial selection
// -----------------------------------------------------------------------------
TrialList select_trials(const Rows& rel, const std::vector<bool>& candidate, int rows,
                        int length, const TrialCfg& cfg) {
  TrialList list;
  std::vector<std::pair<int, int>> ranked;  // (score, stream position)
  for (int c = length - 1; c >= 0; --c) {
    if (!candidate[c]) continue;
    int score = 0;
    for (int r = 0; r < rows; ++r) score += rel[r][c];
    ranked.emplace_back(score, length - 1 - c);
  }
  std::stable_sort(ranked.begin(), ranked.end());

  const int in_use = std::max(0, std::min(cfg.count, kMaxTrials));
  const int widest = in_use ? cfg.erase[in_use - 1] : 0;
  const int picked = std::min<int>(widest, static_cast<int>(ranked.size()));
  for (int k = 0; k < in_use; ++k)
    list.taken[k] = std::min<int>(cfg.erase[k], static_cast<int>(ranked.size()));

  std::vector<std::pair<int, int>> chosen;  // (column, level)
  for (int rank = 0; rank < picked; ++rank) {
    int level = 0;
    for (int k = in_use - 1; k >= 0; --k)
      if (rank < cfg.erase[k]) level = k + 1;
    chosen.emplace_back(length - 1 - ranked[rank].second, level);
  }
  std::sort(chosen.begin(), chosen.end(), [](auto& a, auto& b) { return a.first > b.first; });
  for (auto& [col, level] : chosen) {
    list.cols.push_back(col);
    list.level.push_back(level);
  }
  return list;
}

}  // namespace tkm
