// =============================================================================
// tk_model.h : reference model of the decoder
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace tkm {

// -----------------------------------------------------------------------------
// Sizes and codes
// -----------------------------------------------------------------------------
constexpr int kLanes       = 16;
constexpr int kMaxRows     = 8;
constexpr int kMaxParity   = 32;
constexpr int kTaps        = kMaxParity + 1;
constexpr int kProfiles    = 16;
constexpr int kMinLength   = 32;
constexpr int kMaxLength   = 255;
constexpr int kCapacityLen = kMaxParity + 1;

enum Outcome {
  kOutClean     = 0,
  kOutCorrected = 1,
  kOutFailed    = 2,
  kOutShort     = 3,
  kOutLong      = 4,
  kOutProfile   = 5,
  kOutHeader    = 6
};

enum Cause {
  kCauseNone       = 0,
  kCauseCapacity   = 1,
  kCauseRadius     = 2,
  kCauseEquation   = 3,
  kCauseDegree     = 4,
  kCauseBeyond     = 5,
  kCauseRoots      = 6,
  kCauseErrata     = 7,
  kCauseZero       = 8,
  kCauseOverflow   = 9,
  kCauseAmbiguous  = 10,
  kCauseConsistent = 11,
  kCauseHeader     = 12,
  kCauseSpare      = 13
};

// Header checks that share the code of a commit rule (Interface 9.3)
constexpr int kCauseHdrLength = 2;
constexpr int kCauseHdrDim    = 3;
constexpr int kCauseHdrPolicy = 7;

enum Policy {
  kPolicyRaw    = 0,
  kPolicyMarked = 1,
  kPolicyDrop   = 2
};

// -----------------------------------------------------------------------------
// GF(2^8)
// -----------------------------------------------------------------------------
// The tables are shared by every Model, and a Model built with another
// polynomial switches them for the whole process.
void gf_init(unsigned field_poly);
unsigned gf_field_poly();
uint8_t gf_mul(uint8_t a, uint8_t b);
uint8_t gf_inv(uint8_t a);
uint8_t gf_alpha_pow(int e);
int gf_log(uint8_t a);

// Coefficient i at index i
uint8_t poly_eval(const std::vector<uint8_t>& poly, uint8_t x);

// -----------------------------------------------------------------------------
// Profiles and status record
// -----------------------------------------------------------------------------
constexpr int kMaxTrials   = 3;
constexpr int kMaxTrialCol = 32;
constexpr int kRelMax      = 7;
constexpr int kReasonTrial = 9;

// Trial k (1..count) erases erase[k-1] columns and checks against cap[k-1]
struct TrialCfg {
  int count = 0;
  int erase[kMaxTrials] = {0, 0, 0};
  int cap[kMaxTrials] = {0, 0, 0};
};

struct Profile {
  int rows = 0, length = 0, cap = 0, erasure_en = 0, policy = 0;
  int dim[8] = {0};
  TrialCfg trial;
};

// 0 when accepted, else the refusal reason 1..7 or 9 (trial word)
int validate(const Profile&);

// 0 when prof.trial keeps the trial rules against the code of prof, else 9.
// Only the trials in use are checked, and count 0 always passes.
int check_trials(const Profile& prof);

// t_max of trial k (1..3): min(floor(S_k / (l + 1)), min over rows of
// N - K_r - e_k), S_k the sum of N - K_r - e_k over rows
int trial_t_max(const Profile& prof, int k);

// min(c_k, t_max of trial k)
int trial_radius(const Profile& prof, int k);

int frame_beats(int rows, int length);

struct Status {
  int seq = 0;
  int profile = 0;
  int outcome = 0;
  int cause = 0;
  int t = 0;
  int erasures = 0;
  int corrected = 0;
  int header = 0;
  int hdr_fixed = 0;
  int trial = 0;
};

uint64_t pack_status(const Status&);
Status unpack_status(uint64_t record);

// -----------------------------------------------------------------------------
// Streams
// -----------------------------------------------------------------------------
struct InBeat {
  std::array<uint8_t, 16> data{};
  uint16_t flags = 0;
  std::array<uint8_t, 16> rel{7, 7, 7, 7, 7, 7, 7, 7, 7, 7, 7, 7, 7, 7, 7, 7};
  uint8_t profile = 0;
  bool header = false;
  bool last = false;
};

struct OutBeat {
  std::array<uint8_t, 16> data{};
  uint16_t flags = 0;
  bool mark = false;
  bool header = false;
  bool last = false;
};

// Decoder result. lambda, L, seqs and located are those of the last pass,
// erased and erasure_values hold the row flags and their values (empty for
// frames that are not decoded). trial is the trial that decided or was last
// run (0 for pass 0) and trial_cols its columns, descending. columns is the
// column list of a corrected frame (located and trial columns, descending),
// and fixes[r][i] the value added to row r in columns[i]. prof is the profile
// the data beats were checked against, the committed entry or the one a
// header gave (with the trial word the frame runs), and has_profile is set
// when the frame had one.
struct FrameOut {
  uint64_t status = 0;
  bool has_profile = false;
  Profile prof;
  std::vector<OutBeat> beats;
  std::vector<uint8_t> lambda;
  int L = 0;
  bool capacity = false;
  bool ambiguous = false;
  std::vector<int> located;
  std::vector<std::vector<uint8_t>> seqs;
  std::vector<std::vector<int>> erased;
  std::vector<std::vector<uint8_t>> erasure_values;
  int trial = 0;
  std::vector<int> trial_cols;
  std::vector<int> columns;
  std::vector<std::vector<uint8_t>> fixes;
};

// rows[r][c] is coefficient c of row r, flags and REL alike (optional, REL 7
// when absent)
std::vector<InBeat> to_beats(const std::vector<std::vector<uint8_t>>& rows,
                             int profile,
                             const std::vector<std::vector<uint8_t>>* flags = nullptr,
                             const std::vector<std::vector<uint8_t>>* rel = nullptr);

// Inverse of to_beats for a frame of the expected length
void from_beats(const std::vector<InBeat>& beats, int rows, int length,
                std::vector<std::vector<uint8_t>>* symbols,
                std::vector<std::vector<uint8_t>>* flags,
                std::vector<std::vector<uint8_t>>* rel = nullptr);

// -----------------------------------------------------------------------------
// Algorithms
// -----------------------------------------------------------------------------
using Rows = std::vector<std::vector<uint8_t>>;

// ambiguous: some other pair of length L generates every sequence, by the
// rule T - L_T < M - L of the architecture specification (not set on capacity)
struct SynthResult {
  std::vector<uint8_t> lambda;
  int L = 0;
  bool capacity = false;
  bool ambiguous = false;
};

// Rows in order within a time step, sequences right-aligned
SynthResult synthesize(const std::vector<std::vector<uint8_t>>& seqs);
SynthResult synthesize_order(const std::vector<std::vector<uint8_t>>& seqs,
                             const std::vector<int>& row_order);

// Minimal L over all connection polynomials, by elimination for L = 0, 1, ...
int shortest_lfsr_exhaustive(const std::vector<std::vector<uint8_t>>& seqs,
                             std::vector<uint8_t>* lambda);

// Rank of the stacked equations sum_{j=1..L} Lambda_j s_r[n-j] = s_r[n],
// L <= n < len_r, in the L unknowns. A solution of length L is unique
// exactly when the rank is L.
int stacked_rank(const std::vector<std::vector<uint8_t>>& seqs, int L);

// Lambda_0 = 1, deg Lambda <= L and every equation L <= n < len_r holds
bool generates(const std::vector<uint8_t>& lambda, int L,
               const std::vector<std::vector<uint8_t>>& seqs);

std::vector<uint8_t> syndromes(const std::vector<uint8_t>& row, int K);

// Forney values X^(1-K) Omega(X^-1) / locator'(X^-1), Omega = syn * locator
// mod x^len(syn). Takes Lambda or an errata locator Gamma_r.
std::vector<uint8_t> error_values(const std::vector<uint8_t>& syn, int K,
                                  const std::vector<uint8_t>& lambda,
                                  const std::vector<int>& cols);

// Row of N symbols, info[i] in column N-1-i, parity in columns 0 to N-K-1
std::vector<uint8_t> encode(const std::vector<uint8_t>& info, int N, int K);

// -----------------------------------------------------------------------------
// Erasures
// -----------------------------------------------------------------------------
// Product of (1 - alpha^c x) over the columns
std::vector<uint8_t> column_locator(const std::vector<int>& cols);

// Polynomial product, coefficient i at index i
std::vector<uint8_t> poly_mul(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b);

// Modified syndromes T_n = (S * Psi)_(n+e), n = 0 .. len(syn)-e-1, where
// Psi = column_locator(erased) and e = erased.size(). For no erasures T = S.
std::vector<uint8_t> modified_syndromes(const std::vector<uint8_t>& syn,
                                        const std::vector<int>& erased);

// Flags of the frame's rows as the decoder takes them. cols[r] lists the
// flagged columns of row r in arrival order (descending), all of them even
// past N-K_r. count is the ERASURES field (each row at most N-K_r), and
// overflow is set when a row has more flags than N-K_r. A profile with
// erasure_en 0 or a build without erasures takes no flags.
struct Erasures {
  std::vector<std::vector<int>> cols;
  int count = 0;
  bool overflow = false;
};

Erasures capture_erasures(const Profile& prof, const Rows& flags, bool erasure_build = true);

// Radius applied to a frame in trial k: min(c_k, t_f), t_f the t_max of
// trial k with f_r + e_k erasures in row r
int trial_frame_radius(const Profile& prof, int k, const Erasures& erasures);

// Errata locator Gamma_r = Lambda * product of (1 - alpha^c x) over the
// erased columns of the row that are not located
std::vector<uint8_t> errata_locator(const std::vector<uint8_t>& lambda,
                                    const std::vector<int>& located,
                                    const std::vector<int>& erased);

// Coefficients deg Gamma .. len(syn)-1 of S * Gamma are zero
bool errata_consistent(const std::vector<uint8_t>& syn, const std::vector<uint8_t>& gamma);

// -----------------------------------------------------------------------------
// Trial erasures
// -----------------------------------------------------------------------------
// The columns of the trials in use, in descending column order, each with
// the first trial that erases it. taken[k-1] is min(e_k, candidates).
struct TrialList {
  std::vector<int> cols;
  std::vector<int> level;
  int taken[kMaxTrials] = {0, 0, 0};
};

// rel[r][c] is the reliability (0..7) of row r in column c, for rows below
// rows and columns below length. candidate[c] is false for a column with a
// flag that the decoder takes in any row. Columns are ranked by the sum of
// rel over their rows, ties by stream order (higher column first).
TrialList select_trials(const Rows& rel, const std::vector<bool>& candidate, int rows,
                        int length, const TrialCfg& cfg);

// Causes of the engine and the root search, the ones that start a trial
bool starts_trial(int cause);

// Trial k (1..3) fits the frame: every row keeps f_r + e_k <= N - K_r and the
// list has e_k candidates for it
bool trial_fits(const Profile& prof, const Erasures& erasures, const TrialList& list, int k);

// Columns of trial k, descending
std::vector<int> trial_columns(const TrialList& list, int k);

// -----------------------------------------------------------------------------
// Validity and decision
// -----------------------------------------------------------------------------
// Checks of the root search, capacity to errata (causes 1, 2, 3, 10, 4, 5, 6,
// 7), on a locator with located columns in descending order. erased[r] holds
// the erased columns of row r; null means no erasures. Returns the first
// failing cause or kCauseNone. located is filled from the roots check on.
int check_locator(const Profile& prof, const SynthResult& synth, std::vector<int>* located,
                  const std::vector<std::vector<int>>* erased = nullptr);

// Full decision on the raw syndromes of a frame (rows below prof.rows). In a
// trial, erased[r] holds the row's flags followed by the trial columns, and
// erasures counts both.
struct Decision {
  int outcome = kOutClean;
  int cause = kCauseNone;
  int t = 0;
  int corrected = 0;
  int erasures = 0;
  SynthResult synth;
  Rows seqs;                                 // sequences of the synthesis (CTX_MOD)
  std::vector<int> located;
  Rows values;                               // [row][located index], 0 where erased
  std::vector<std::vector<int>> erased;      // [row] erased columns, arrival order
  Rows erasure_values;                       // [row][erased index]
  int trial = 0;                             // pass that decided or ran last
  std::vector<int> trial_cols;               // descending
  std::vector<int> columns;                  // column list of a corrected frame
  Rows fixes;                                // [row][column list index]
};

Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn);

// Pass 0 alone, whatever prof.trial. Overflow fails with cause overflow
// before the fast path.
Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn,
                const Erasures& erasures);

// Pass 0, then the trials of prof.trial from the list while the last pass
// failed with a cause that starts a trial and the next trial fits
Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn,
                const Erasures& erasures, const TrialList& list);

// Trial k (1..3) alone, with the trial's columns of the list
Decision decide_trial(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn,
                      const Erasures& erasures, const TrialList& list, int k);

// The evaluator's part on a locator that passed the root search: takes
// dec->synth, located, erased and cause, then applies consistency, errata
// values and the zero check, and fills outcome, cause, corrected, values
// and erasure_values. A cause already set only makes the outcome failed.
void evaluate(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn, Decision* dec);

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
// Generator, product of (x - alpha^j) for j = K .. N-1, coefficient i at
// index i, monic of degree N-K
std::vector<uint8_t> generator(int N, int K);

// Generator table: address {profile, row, half}, coefficient i of the
// generator of row r in half i/16, bits 8*(i mod 16). The monic coefficient
// N-K is not stored, and coefficients from N-K to 31 are 0.
int gen_table_address(int profile, int row, int half);
std::array<uint8_t, 16> gen_table_word(const Profile& prof, int row, int half);

// Rows of a frame from its information symbols in decoder egress order
Rows encode_rows(const Profile& prof, const std::vector<uint8_t>& info_stream);

// Information symbols of a frame in decoder egress order
std::vector<uint8_t> info_stream(const Profile& prof, const Rows& rows);

// One encoder frame. beats holds the ingress beats up to and including
// the one with last (beats after it are ignored). With header on the first
// beat the output starts with the two header beats of the profile. length_error is set for a
// short or long frame and for an uncommitted profile, the frames counted in
// ENC_LEN_ERR. output is set for the frames counted in ENC_FRAMES.
struct EncOut {
  std::vector<InBeat> beats;  // decoder ingress format, flags 0
  bool output = false;
  bool short_frame = false;
  bool long_frame = false;
  bool profile_error = false;
  bool length_error = false;
};

// -----------------------------------------------------------------------------
// Header frames
// -----------------------------------------------------------------------------
constexpr int kHdrLength = 32;
constexpr int kHdrInfo   = 8;
constexpr int kHdrParity = kHdrLength - kHdrInfo;
constexpr int kHdrT      = kHdrParity / 2;
constexpr int kHdrBeats  = 2;

using HeaderWord = std::array<uint8_t, kHdrLength>;
using HeaderInfo = std::array<uint8_t, kHdrInfo>;

// HDR_CFG
struct HdrCfg {
  int enable = 0, cap = 0, erasure_en = 0, policy = 0;
};

uint32_t hdr_cfg_word(const HdrCfg&);
HdrCfg hdr_cfg_of(uint32_t word);

// Information symbols from l, N and the field N - K_r - 1 of every row
HeaderInfo header_info(int rows, int length, const std::array<int, kMaxRows>& fields,
                       int spare_low = 0, int spare_top = 0);

// The header of a profile, fields of rows at and past l and spare bits 0
HeaderInfo header_info(const Profile& prof);

// Codeword in stream order: symbol s is coefficient 31 - s, beat s / 16
HeaderWord header_encode(const HeaderInfo& info);

// cause is 0 or the first failing check of Interface 9.3. fixed is L of a
// correctable header (also when a later check fails) and 0 for cause 12.
// word is the corrected header. prof is the applied profile when cause is 0.
struct HeaderResult {
  int        cause = kCauseNone;
  int        fixed = 0;
  HeaderWord word{};
  Profile    prof;
};

HeaderResult header_decode(const HeaderWord& received, const HdrCfg& cfg,
                           bool erasure_build = true);

// min(CAP, floor(S / (l + 1)), min over r < l of N - K_r)
int applied_cap(int cfg_cap, const Profile& prof);

// Egress header beat of a frame's applied profile: PROF_CFG, PROF_DIM0 and
// PROF_DIM1 layouts in bits 95:0
std::array<uint8_t, 16> header_beat_data(const Profile& prof);

// -----------------------------------------------------------------------------
// Decoder model
// -----------------------------------------------------------------------------
// Build options of tk_irs_top. Without erasures the ingress flags are
// ignored, ERASURES and ERASE are 0, a commit stores erasure_en 0 and
// TRIALS 0, and HDR_TRIAL reads 0.
// Without the encoder, encode_frame gives no output and counts nothing.
struct Build {
  bool erasure = true;
  bool encoder = true;
};

class Model {
 public:
  explicit Model(unsigned field_poly = 0x11d, Build build = Build{});
  void reset();
  int commit(int id, const Profile&);
  bool committed(int id) const;
  const Profile& profile(int id) const;
  const Build& build() const { return build_; }
  // HDR_CFG as a frame starting now captures it
  void set_hdr_cfg(const HdrCfg& cfg);
  const HdrCfg& hdr_cfg() const { return hdr_cfg_; }
  // HDR_TRIAL as a frame starting now captures it
  void set_hdr_trial(const TrialCfg& cfg);
  const TrialCfg& hdr_trial() const { return hdr_trial_; }
  FrameOut frame(const std::vector<InBeat>& beats);
  EncOut encode_frame(const std::vector<InBeat>& beats);
  int next_seq() const { return seq_; }
  uint32_t enc_frames() const { return enc_frames_; }
  uint32_t enc_len_err() const { return enc_len_err_; }

 private:
  Build build_;
  std::array<Profile, kProfiles> profiles_{};
  std::array<bool, kProfiles> valid_{};
  HdrCfg hdr_cfg_;
  TrialCfg hdr_trial_;
  int seq_ = 0;
  uint32_t enc_frames_ = 0;
  uint32_t enc_len_err_ = 0;

  FrameOut header_frame(const std::vector<InBeat>& beats, int count, Status st);
  void decode_data(const Profile& prof, const std::vector<InBeat>& beats, Status* st,
                   FrameOut* out) const;
};

}  // namespace tkm
