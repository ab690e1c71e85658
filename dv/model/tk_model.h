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
  kOutProfile   = 5
};

enum Cause {
  kCauseNone     = 0,
  kCauseCapacity = 1,
  kCauseRadius   = 2,
  kCauseEquation = 3,
  kCauseDegree   = 4,
  kCauseBeyond   = 5,
  kCauseRoots    = 6,
  kCauseErrata   = 7,
  kCauseZero     = 8,
  kCauseOverflow = 9
};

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
struct Profile {
  int rows = 0, length = 0, cap = 0, erasure_en = 0, policy = 0;
  int dim[8] = {0};
};

// 0 when accepted, else the refusal reason 1..7
int validate(const Profile&);

int frame_beats(int rows, int length);

struct Status {
  int seq = 0;
  int profile = 0;
  int outcome = 0;
  int cause = 0;
  int t = 0;
  int erasures = 0;
  int corrected = 0;
};

uint64_t pack_status(const Status&);
Status unpack_status(uint64_t record);

// -----------------------------------------------------------------------------
// Streams
// -----------------------------------------------------------------------------
struct InBeat {
  std::array<uint8_t, 16> data{};
  uint16_t flags = 0;
  uint8_t profile = 0;
  bool last = false;
};

struct OutBeat {
  std::array<uint8_t, 16> data{};
  uint16_t flags = 0;
  bool mark = false;
  bool last = false;
};

struct FrameOut {
  uint64_t status = 0;
  std::vector<OutBeat> beats;
  std::vector<uint8_t> lambda;
  int L = 0;
  bool capacity = false;
  std::vector<int> located;
};

// rows[r][c] is coefficient c of row r, flags alike (optional)
std::vector<InBeat> to_beats(const std::vector<std::vector<uint8_t>>& rows,
                             int profile,
                             const std::vector<std::vector<uint8_t>>* flags = nullptr);

// Inverse of to_beats for a frame of the expected length
void from_beats(const std::vector<InBeat>& beats, int rows, int length,
                std::vector<std::vector<uint8_t>>* symbols,
                std::vector<std::vector<uint8_t>>* flags);

// -----------------------------------------------------------------------------
// Algorithms
// -----------------------------------------------------------------------------
struct SynthResult {
  std::vector<uint8_t> lambda;
  int L = 0;
  bool capacity = false;
};

// Rows in order within a time step, sequences right-aligned
SynthResult synthesize(const std::vector<std::vector<uint8_t>>& seqs);
SynthResult synthesize_order(const std::vector<std::vector<uint8_t>>& seqs,
                             const std::vector<int>& row_order);

// Minimal L over all connection polynomials, by elimination for L = 0, 1, ...
int shortest_lfsr_exhaustive(const std::vector<std::vector<uint8_t>>& seqs,
                             std::vector<uint8_t>* lambda);

// Lambda_0 = 1, deg Lambda <= L and every equation L <= n < len_r holds
bool generates(const std::vector<uint8_t>& lambda, int L,
               const std::vector<std::vector<uint8_t>>& seqs);

std::vector<uint8_t> syndromes(const std::vector<uint8_t>& row, int K);

std::vector<uint8_t> error_values(const std::vector<uint8_t>& syn, int K,
                                  const std::vector<uint8_t>& lambda,
                                  const std::vector<int>& cols);

std::vector<uint8_t> encode(const std::vector<uint8_t>& info, int N, int K);

// Checks capacity to errata on a locator, located columns in descending order.
// Returns the first failing cause or kCauseNone.
int check_locator(const Profile& prof, const SynthResult& synth,
                  std::vector<int>* located);

// Full decision on the syndromes of a frame (rows below prof.rows)
struct Decision {
  int outcome = kOutClean;
  int cause = kCauseNone;
  int t = 0;
  int corrected = 0;
  SynthResult synth;
  std::vector<int> located;
  std::vector<std::vector<uint8_t>> values;  // [row][located index]
};

Decision decide(const Profile& prof, const std::vector<std::vector<uint8_t>>& syn);

// -----------------------------------------------------------------------------
// Decoder model
// -----------------------------------------------------------------------------
class Model {
 public:
  explicit Model(unsigned field_poly = 0x11d);
  void reset();
  int commit(int id, const Profile&);
  bool committed(int id) const;
  const Profile& profile(int id) const;
  FrameOut frame(const std::vector<InBeat>& beats);
  int next_seq() const { return seq_; }

 private:
  std::array<Profile, kProfiles> profiles_{};
  std::array<bool, kProfiles> valid_{};
  int seq_ = 0;
};

}  // namespace tkm
