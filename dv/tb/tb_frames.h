// =============================================================================
// tb_frames.h : test frame construction and generator input
// =============================================================================
#ifndef TB_FRAMES_H
#define TB_FRAMES_H

#include <cstdint>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "tk_model.h"

namespace tb {

using Row  = std::vector<uint8_t>;
using Rows = std::vector<Row>;

// -----------------------------------------------------------------------------
// Profiles
// -----------------------------------------------------------------------------
uint32_t cfg_word(const tkm::Profile& prof);
uint32_t dim_word(const tkm::Profile& prof, int half);

// Trial word in the TRIAL0 (TRIALS and e_k) and TRIAL1 (c_k) layouts, shared by
// STAGE_TRIAL, PROF_TRIAL and HDR_TRIAL. trial_cfg reads the pair back.
uint32_t trial_word(const tkm::TrialCfg& cfg, int word);
tkm::TrialCfg trial_cfg(uint32_t word0, uint32_t word1);
tkm::TrialCfg make_trials(const std::vector<std::pair<int, int>>& erase_cap);
tkm::Profile make_profile(int rows, int length, const std::vector<int>& dims, int cap, int policy);

// Half the minimum distance of the weakest row
int t_guaranteed(const tkm::Profile& prof);

// min(floor(sum(N - K) / (l + 1)), N - max K)
int t_max(const tkm::Profile& prof);

int info_symbols(const tkm::Profile& prof);

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
enum class Kind {
  kGood,
  kShort,
  kLong,
  kNoise
};

struct Frame {
  Kind         kind = Kind::kGood;
  int          profile = 0;
  tkm::Profile prof;
  bool         truth = false;
  Rows         info;
  Rows         cw;
  Rows         rx;
  Rows         flags;
  int          errors = 0;
  bool         must_fail = false;
  bool         must_decode = false;
  int          want_cause = -1;
  bool         galois = false;
  std::vector<bool> galois_ok;
  Rows         galois_cw;
  std::string  name;
  std::vector<tkm::InBeat> beats;

  // REL of every symbol, rel[r][c] from 0 to 7. Empty means 7 everywhere, and
  // build_beats then leaves every lane at 7 without drawing from the stream.
  Rows         rel;

  // Generator trial lines: tcol gives gen_trial_cols[k - 1], descending, and
  // tdec the trial that decided or ran last (-1 without a tdec line). The
  // dec line of a tdec block is the result of that schedule.
  std::vector<std::vector<int>> gen_trial_cols;
  int          gen_trial = -1;

  // Header frame: the received header, its symbol errors, and frame.prof is
  // the profile the header describes
  bool            header = false;
  tkm::HeaderWord hdr_rx{};
  int             hdr_errors = 0;
};

using Rng = std::mt19937_64;

int uniform(Rng& rng, int low, int high);
bool chance(Rng& rng, double p);

// Random codeword per row, no errors
Frame clean_frame(Rng& rng, int profile, const tkm::Profile& prof);

// Adds errors at t distinct columns. Every hit row gets a nonzero value in
// every error column. With proportional set, row 1 is a multiple of row 0.
void add_column_errors(Rng& rng, Frame& frame, int t, const std::vector<int>& rows_hit,
                       bool proportional);

void add_erasures(Rng& rng, Frame& frame, int count, bool on_errors);

// Flags count unflagged columns of one row, each corrupted with the given
// probability
void add_row_erasures(Rng& rng, Frame& frame, int row, int count, double corrupt);

// Flags the given columns of one row, corrupted when asked
void flag_columns(Rng& rng, Frame& frame, int row, const std::vector<int>& columns, bool corrupt);

// Adds a nonzero error to one symbol
void corrupt_symbol(Rng& rng, Frame& frame, int row, int column);

// REL of every symbol against frame.cw: ideal gives symbols in error 0 or 1
// and the others 2 to 7, uninformative 0 to 7 everywhere. Call after the
// errors and flags are in and before build_beats.
enum class Reliability {
  kIdeal,
  kUninformative
};
void set_reliability(Rng& rng, Frame& frame, Reliability kind);

// The decoder's candidate ranking, written apart from the model: a column
// with a flag taken in any row is no candidate, the others rank by the sum
// of REL over the rows, lowest first, ties to the higher column. Gives the
// columns of trial k (1 to 3), descending, and an empty list when the frame
// has fewer than e_k candidates.
std::vector<int> ranked_trial_columns(const Frame& frame, const tkm::Profile& prof,
                                      bool erasures_on, int k);

// -----------------------------------------------------------------------------
// Errata
// -----------------------------------------------------------------------------
// What a decoder with the given erasure setting sees in a frame with truth.
// Columns count as errors when some row differs there without a flag taken.
struct Errata {
  std::vector<int> erased;
  int  flags_taken = 0;
  int  columns = 0;
  int  changed = 0;
  bool overflow = false;
  bool within = false;
};

Errata errata_of(const Frame& frame, const tkm::Profile& prof, bool erasures_on);

// Radius of trial k on a frame with these flags: min(c_k, t_f), t_f taken
// with f_r + e_k erased in row r
int trial_radius_of(const tkm::Profile& prof, const Errata& errata, int k);

// Error columns of a frame with truth outside its flags and the given
// columns, and whether it lies inside the radius of trial k
struct TrialErrata {
  int  columns = 0;
  bool within = false;
};
TrialErrata trial_errata_of(const Frame& frame, const tkm::Profile& prof, bool erasures_on,
                            const std::vector<int>& trial_cols, int k);

// Flags of the information symbols in egress stream order
Rows unpack_info_flags(const tkm::Profile& prof, const std::vector<tkm::OutBeat>& beats);

// Sequences the locator must generate, the modified syndromes of Forney
std::vector<uint8_t> modified_syndromes(const Row& row, int dim, const Row& flags);

// Stream beats of frame.rx with random padding, profile on the first beat
// only. A header frame gets its two header beats first, with HEADER on the
// first of them and random flags and HEADER bits on the others.
void build_beats(Rng& rng, Frame& frame);

// Makes frame a header frame of its profile with errors in as many random
// header symbols. frame.profile becomes the tag of the status record.
void set_header(Rng& rng, Frame& frame, int errors);

// Received header with errors at random symbols
tkm::HeaderWord header_word(Rng& rng, const tkm::HeaderInfo& info, int errors);

// The beats after the header of a header frame, all beats of other frames
std::vector<tkm::InBeat> data_beats(const Frame& frame);

// A header frame is cut inside its data beats
void make_short(Rng& rng, Frame& frame);
void make_long(Rng& rng, Frame& frame);
Frame noise_frame(Rng& rng, int profile, int beats);

// Information symbols per row in egress stream order
Rows unpack_info(const tkm::Profile& prof, const std::vector<tkm::OutBeat>& beats);

// Blocks written by the frame generator
std::vector<Frame> read_generator_file(const std::string& path, std::string* error);

}  // namespace tb

#endif  // TB_FRAMES_H
