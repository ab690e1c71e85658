// =============================================================================
// tb_frames.h : test frame construction and generator input
// =============================================================================
#ifndef TB_FRAMES_H
#define TB_FRAMES_H

#include <cstdint>
#include <random>
#include <string>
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
