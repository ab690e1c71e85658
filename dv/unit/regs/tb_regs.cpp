// =============================================================================
// tb_regs.cpp : register, commit and generator bank unit test
// =============================================================================
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_regs.h"
#include "tk_irs_regs.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

constexpr int kProfiles   = 16;
constexpr int kRows       = 8;
constexpr int kProfileW   = 85;
constexpr int kTrialW     = 38;
constexpr int kTrials     = 3;
constexpr int kGenWords   = 4;
constexpr int kCommitWait = 2000;

using GenWord = std::array<uint32_t, kGenWords>;

// -----------------------------------------------------------------------------
// Profiles and the software checks
// -----------------------------------------------------------------------------
struct Trial {
  int count = 0;
  std::array<int, kTrials> erase = {};
  std::array<int, kTrials> cap = {};

  bool operator==(const Trial &o) const {
    return count == o.count && erase == o.erase && cap == o.cap;
  }
};

struct Profile {
  int rows = 1;
  int length = 32;
  int cap = 0;
  int erasure_en = 0;
  int policy = 0;
  std::array<int, kRows> dim = {};
  Trial trial;

  bool operator==(const Profile &o) const {
    return rows == o.rows && length == o.length && cap == o.cap && erasure_en == o.erasure_en &&
           policy == o.policy && dim == o.dim && trial == o.trial;
  }
};

uint32_t trial0_word(const Trial &t) {
  uint32_t word = uint32_t(t.count) << TK_IRS_TRIAL0_TRIALS_SHIFT & TK_IRS_TRIAL0_TRIALS_MASK;
  for (int k = 1; k <= kTrials; k++) {
    word |= uint32_t(t.erase[k - 1]) << TK_IRS_TRIAL0_E_SHIFT(k) & TK_IRS_TRIAL0_E_MASK(k);
  }
  return word;
}

uint32_t trial1_word(const Trial &t) {
  uint32_t word = 0;
  for (int k = 1; k <= kTrials; k++) {
    word |= uint32_t(t.cap[k - 1]) << TK_IRS_TRIAL1_C_SHIFT(k) & TK_IRS_TRIAL1_C_MASK(k);
  }
  return word;
}

Trial trial_from_words(uint32_t word0, uint32_t word1) {
  Trial t;
  t.count = int((word0 & TK_IRS_TRIAL0_TRIALS_MASK) >> TK_IRS_TRIAL0_TRIALS_SHIFT);
  for (int k = 1; k <= kTrials; k++) {
    t.erase[k - 1] = int((word0 & TK_IRS_TRIAL0_E_MASK(k)) >> TK_IRS_TRIAL0_E_SHIFT(k));
    t.cap[k - 1] = int((word1 & TK_IRS_TRIAL1_C_MASK(k)) >> TK_IRS_TRIAL1_C_SHIFT(k));
  }
  return t;
}

// The reference model's view of a profile
tkm::Profile model_profile(const Profile &p) {
  tkm::Profile m;
  m.rows = p.rows;
  m.length = p.length;
  m.cap = p.cap;
  m.erasure_en = p.erasure_en;
  m.policy = p.policy;
  for (int r = 0; r < kRows; r++) m.dim[r] = p.dim[r];
  m.trial.count = p.trial.count;
  for (int k = 0; k < kTrials; k++) {
    m.trial.erase[k] = p.trial.erase[k];
    m.trial.cap[k] = p.trial.cap[k];
  }
  return m;
}

uint32_t cfg_word(const Profile &p) {
  return (uint32_t(p.rows) << TK_IRS_CFG_ROWS_SHIFT & TK_IRS_CFG_ROWS_MASK) |
         (uint32_t(p.length) << TK_IRS_CFG_LENGTH_SHIFT & TK_IRS_CFG_LENGTH_MASK) |
         (uint32_t(p.cap) << TK_IRS_CFG_CAP_SHIFT & TK_IRS_CFG_CAP_MASK) |
         (uint32_t(p.erasure_en) << TK_IRS_CFG_ERASURE_EN_SHIFT & TK_IRS_CFG_ERASURE_EN_MASK) |
         (uint32_t(p.policy) << TK_IRS_CFG_POLICY_SHIFT & TK_IRS_CFG_POLICY_MASK);
}

uint32_t dim_word(const Profile &p, int reg) {
  uint32_t word = 0;
  for (int i = 0; i < 4; i++) word |= uint32_t(p.dim[4 * reg + i] & 0xFF) << TK_IRS_DIM_SHIFT(i);
  return word;
}

int validate(const Profile &p) {
  if (p.rows == 0 || p.rows > kRows) return TK_IRS_REASON_ROWS;
  if (p.length < 32) return TK_IRS_REASON_LENGTH;
  int sum = 0;
  int max_dim = 0;
  for (int r = 0; r < p.rows; r++) {
    if (p.dim[r] == 0 || p.dim[r] >= p.length) return TK_IRS_REASON_DIM;
  }
  for (int r = 0; r < p.rows; r++) {
    if (p.length - p.dim[r] > 32) return TK_IRS_REASON_PARITY;
    sum += p.length - p.dim[r];
    if (p.dim[r] > max_dim) max_dim = p.dim[r];
  }
  if (p.cap * (p.rows + 1) > sum) return TK_IRS_REASON_CAP_SUM;
  if (p.cap > p.length - max_dim) return TK_IRS_REASON_CAP_MAX;
  if (p.policy == 3) return TK_IRS_REASON_POLICY;
  return TK_IRS_REASON_NONE;
}

// Reasons 1 to 7 here, and 9 from the reference model, which must agree on
// the others
int validate_trial(const Profile &p, bool erasure) {
  Profile taken = p;
  if (!erasure) taken.trial = Trial();
  const int reason = validate(taken);
  const int model = tkm::validate(model_profile(taken));
  if (reason != 0 ? model != reason : model != 0 && model != TK_IRS_REASON_TRIAL) return -1;
  return model;
}

// -----------------------------------------------------------------------------
// Generator expansion in software
// -----------------------------------------------------------------------------
struct Field {
  std::array<uint8_t, 256> exp = {};
  unsigned poly;
  explicit Field(unsigned field_poly) : poly(field_poly) {
    unsigned x = 1;
    for (int e = 0; e < 255; e++) {
      exp[e] = uint8_t(x);
      x <<= 1;
      if (x & 0x100) x ^= poly;
    }
    exp[255] = 1;
  }
  uint8_t mul(uint8_t a, uint8_t b) const {
    unsigned p = 0;
    for (int i = 0; i < 8; i++) {
      if (b >> i & 1) p ^= unsigned(a) << i;
    }
    for (int i = 14; i >= 8; i--) {
      if (p >> i & 1) p ^= poly << (i - 8);
    }
    return uint8_t(p);
  }
};

// Words {half 0, half 1} of prod_{j=K}^{N-1} (x + alpha^j), leading 1 dropped
std::array<GenWord, 2> expand(const Field &f, int length, int dim) {
  std::vector<uint8_t> g = {1};
  for (int j = dim; j < length; j++) {
    const uint8_t root = f.exp[j % 255];
    std::vector<uint8_t> next(g.size() + 1, 0);
    for (size_t i = 0; i < g.size(); i++) {
      next[i + 1] ^= g[i];
      next[i] ^= f.mul(root, g[i]);
    }
    g = next;
  }
  std::array<GenWord, 2> words = {};
  const int degree = length - dim;
  for (int i = 0; i < degree && i < 32; i++) {
    words[i / 16][(i % 16) / 4] |= uint32_t(g[i]) << (8 * (i % 4));
  }
  return words;
}

std::string hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", v);
  return text;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------
struct Switch {
  uint64_t cycle;
  int profile;
};

class Bench {
 public:
  // The reset starts high and falls, so the random initial state sees an
  // asserted reset before the first clock edge
  explicit Bench(uint32_t seed) : rng_(seed), field_(0x11D) {
    dut_.clk_i = 0;
    dut_.rst_ni = 1;
    idle();
    dut_.eval();
    dut_.rst_ni = 0;
    dut_.eval();
  }
  ~Bench() { dut_.final(); }

  std::mt19937 &rng() { return rng_; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  bool failed() const { return !error_.empty(); }
  const std::string &error() const { return error_; }
  void fail(const std::string &why) {
    if (error_.empty()) error_ = why + " (cycle " + std::to_string(cycles_) + ")";
  }
  void require(bool ok, const std::string &why) {
    if (!ok) fail(why);
  }
  uint64_t cycles() const { return cycles_; }
  bool encoder() const { return encoder_; }
  bool erasure() const { return erasure_; }
  const Field &field() const { return field_; }

  void reset() {
    idle();
    for (auto &bank : mem_) bank.clear();
    switches_.clear();
    writes_.clear();
    prev_valid_ = 0;
    prev_bank_ = 0;
    prev_profiles_valid_ = false;
    dut_.rst_ni = 0;
    dut_.eval();
    for (int i = 0; i < 2; i++) tick();
    dut_.rst_ni = 1;
    dut_.eval();
    tick();
    const uint32_t build = read(TK_IRS_BUILD);
    encoder_ = (build & TK_IRS_BUILD_ENCODER_EN_MASK) != 0;
    erasure_ = (build & TK_IRS_BUILD_ERASURE_EN_MASK) != 0;
    const unsigned poly = 0x100u | (build & TK_IRS_BUILD_FIELD_POLY_MASK) >>
                                       TK_IRS_BUILD_FIELD_POLY_SHIFT;
    field_ = Field(poly);
  }

  // ---------------------------------------------------------------------------
  // APB, setup then access phase, with pready checked in every access phase
  // ---------------------------------------------------------------------------
  uint32_t access(bool write, uint32_t addr, uint32_t data) {
    dut_.apb_psel_i = 1;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = write;
    dut_.apb_paddr_i = addr & 0xFFF;
    dut_.apb_pwdata_i = data;
    tick();
    dut_.apb_penable_i = 1;
    dut_.eval();
    if (!dut_.apb_pready_o) fail("wait state at " + hex(addr));
    if (dut_.apb_pslverr_o) fail("pslverr at " + hex(addr));
    const uint32_t rdata = dut_.apb_prdata_o;
    ++accesses_;
    tick();
    dut_.apb_psel_i = 0;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = 0;
    dut_.eval();
    return rdata;
  }
  uint32_t read(uint32_t addr) { return access(false, addr, 0); }
  void write(uint32_t addr, uint32_t data) { access(true, addr, data); }
  void expect(uint32_t addr, uint32_t value, const std::string &what) {
    const uint32_t seen = read(addr);
    if (seen != value) fail(what + ": read " + hex(seen) + ", expected " + hex(value));
  }

  void stage(const Profile &p) {
    write(TK_IRS_STAGE_CFG, cfg_word(p));
    write(TK_IRS_STAGE_DIM0, dim_word(p, 0));
    write(TK_IRS_STAGE_DIM1, dim_word(p, 1));
    write(TK_IRS_STAGE_TRIAL0, trial0_word(p.trial));
    write(TK_IRS_STAGE_TRIAL1, trial1_word(p.trial));
  }

  // The entry a build makes of a staged profile
  Profile applied(const Profile &p) const {
    Profile a = p;
    if (!erasure_) {
      a.erasure_en = 0;
      a.trial = Trial();
    }
    return a;
  }

  // Polls COMMIT_BUSY and returns STATUS once it is clear
  uint32_t wait_commit() {
    uint32_t status = 0;
    for (int poll = 0; poll < kCommitWait; poll++) {
      status = read(TK_IRS_STATUS);
      if (!(status & TK_IRS_STATUS_COMMIT_BUSY_MASK)) return status;
    }
    fail("COMMIT_BUSY stuck");
    return status;
  }

  int status_reason(uint32_t status) const {
    if (!(status & TK_IRS_STATUS_REFUSED_MASK)) return 0;
    return int((status & TK_IRS_STATUS_REASON_MASK) >> TK_IRS_STATUS_REASON_SHIFT);
  }

  void run(int clocks) {
    for (int i = 0; i < clocks; i++) tick();
  }

  // ---------------------------------------------------------------------------
  // Side inputs
  // ---------------------------------------------------------------------------
  void set_busy(int profile, int bank, bool busy) {
    const uint32_t bit = 1u << (2 * profile + bank);
    dut_.gen_busy_i = busy ? (dut_.gen_busy_i | bit) : (dut_.gen_busy_i & ~bit);
  }
  void clear_busy() { dut_.gen_busy_i = 0; }
  void set_reads(bool on) {
    random_reads_ = on;
    dut_.gen_rd_valid_i = 0;
  }

  void pulse_event(int outcome, int cause, int t) {
    uint64_t word = uint64_t(outcome & 7) << TK_IRS_STS_OUTCOME_SHIFT |
                    uint64_t(cause & 15) << TK_IRS_STS_CAUSE_SHIFT |
                    uint64_t(t & 63) << TK_IRS_STS_T_SHIFT;
    dut_.event_valid_i = 1;
    dut_.event_i = word;
    tick();
    dut_.event_valid_i = 0;
    dut_.event_i = 0;
  }
  void pulse_enc_len_err() {
    dut_.enc_len_err_i = 1;
    tick();
    dut_.enc_len_err_i = 0;
  }
  void pulse_saturated() {
    dut_.stats_saturated_i = 1;
    tick();
    dut_.stats_saturated_i = 0;
  }
  bool irq() const { return dut_.irq_o; }
  Trial hdr_trial() const {
    const uint64_t word = dut_.hdr_trial_o;
    return decode_trial([&](int lsb, int width) { return int(word >> lsb & ((1u << width) - 1)); });
  }
  int stats_clears() const { return stats_clears_; }

  // ---------------------------------------------------------------------------
  // Observed state
  // ---------------------------------------------------------------------------
  Profile entry(int p) const { return prev_profiles_[p]; }
  bool valid(int p) const { return prev_valid_ >> p & 1; }
  int bank(int p) const { return prev_bank_ >> p & 1; }
  const std::vector<Switch> &switches() const { return switches_; }
  void clear_switches() { switches_.clear(); }
  struct Write {
    uint64_t cycle;
    int bank;
    int addr;
    GenWord data;
  };
  const std::vector<Write> &writes() const { return writes_; }
  void clear_writes() { writes_.clear(); }

  // Reads a bank word through the table's read port
  GenWord read_gen(int bank, int addr) {
    const bool saved = random_reads_;
    random_reads_ = false;
    dut_.gen_rd_valid_i = 1;
    dut_.gen_rd_bank_i = bank;
    dut_.gen_rd_addr_i = addr;
    tick();
    dut_.gen_rd_valid_i = 0;
    dut_.eval();
    GenWord word = {};
    if (!dut_.gen_rsp_valid_o) fail("no generator response one clock after the read");
    for (int i = 0; i < kGenWords; i++) word[i] = dut_.gen_rsp_data_o[i];
    random_reads_ = saved;
    return word;
  }

 private:
  void idle() {
    dut_.apb_psel_i = 0;
    dut_.apb_penable_i = 0;
    dut_.apb_pwrite_i = 0;
    dut_.apb_paddr_i = 0;
    dut_.apb_pwdata_i = 0;
    dut_.gen_busy_i = 0;
    dut_.event_valid_i = 0;
    dut_.event_i = 0;
    dut_.enc_len_err_i = 0;
    dut_.stats_saturated_i = 0;
    dut_.gen_rd_valid_i = 0;
    dut_.gen_rd_bank_i = 0;
    dut_.gen_rd_addr_i = 0;
  }

  template <typename Wide>
  static int bits(const Wide &wide, int lsb, int width) {
    int value = 0;
    for (int i = 0; i < width; i++) {
      const int b = lsb + i;
      value |= int(wide[b / 32] >> (b % 32) & 1u) << i;
    }
    return value;
  }

  template <typename Bits>
  static Trial decode_trial(Bits bits) {
    Trial t;
    t.count = bits(0, 2);
    for (int k = 0; k < kTrials; k++) {
      t.erase[k] = bits(2 + 6 * k, 6);
      t.cap[k] = bits(2 + 6 * kTrials + 6 * k, 6);
    }
    return t;
  }

  Profile decode(int p) const {
    const int base = kProfileW * p;
    const int trial_base = kTrialW * p;
    Profile prof;
    prof.trial = decode_trial(
        [&](int lsb, int width) { return bits(dut_.trials_o, trial_base + lsb, width); });
    prof.rows = bits(dut_.profiles_o, base, 4);
    prof.length = bits(dut_.profiles_o, base + 4, 8);
    prof.cap = bits(dut_.profiles_o, base + 12, 6);
    prof.erasure_en = bits(dut_.profiles_o, base + 18, 1);
    prof.policy = bits(dut_.profiles_o, base + 19, 2);
    for (int r = 0; r < kRows; r++) prof.dim[r] = bits(dut_.profiles_o, base + 21 + 8 * r, 8);
    return prof;
  }

  void tick() {
    if (random_reads_ && dut_.rst_ni) {
      dut_.gen_rd_valid_i = chance(0.5);
      dut_.gen_rd_bank_i = pick(0, 1);
      dut_.gen_rd_addr_i = pick(0, 255);
    }
    dut_.eval();

    // Generator writes taken at this edge
    if (dut_.rst_ni && dut_.gen_wr_valid_o && dut_.gen_wr_ready_o) {
      Write w;
      w.cycle = cycles_;
      w.bank = dut_.gen_wr_bank_o;
      w.addr = dut_.gen_wr_addr_o;
      for (int i = 0; i < kGenWords; i++) w.data[i] = dut_.gen_wr_data_o[i];
      const int p = w.addr >> 4;
      if (w.bank == (prev_bank_ >> p & 1)) fail("generator write to the active bank");
      if (dut_.gen_busy_i >> (2 * p + w.bank) & 1) fail("generator write to a busy bank");
      mem_[w.bank][w.addr] = w.data;
      writes_.push_back(w);
    }
    if (dut_.rst_ni && dut_.gen_wr_valid_o && !dut_.gen_wr_ready_o) ++write_stalls_;
    if (dut_.stats_clear_o) ++stats_clears_;

    dut_.contextp()->timeInc(1);
    dut_.clk_i = 1;
    dut_.eval();
    dut_.contextp()->timeInc(1);
    dut_.clk_i = 0;
    dut_.eval();
    cycles_++;
    if (dut_.rst_ni) observe();
  }

  // Entry, valid bit and bank of a profile change together, one profile at a time
  void observe() {
    const uint32_t valid = dut_.profile_valid_o;
    const uint32_t bank = dut_.gen_bank_o;
    std::array<Profile, kProfiles> now;
    for (int p = 0; p < kProfiles; p++) now[p] = decode(p);
    if (!prev_profiles_valid_) {
      prev_profiles_ = now;
      prev_valid_ = valid;
      prev_bank_ = bank;
      prev_profiles_valid_ = true;
      return;
    }
    int changed = 0;
    int which = -1;
    for (int p = 0; p < kProfiles; p++) {
      const bool entry = !(now[p] == prev_profiles_[p]);
      const bool v = (valid ^ prev_valid_) >> p & 1;
      const bool b = (bank ^ prev_bank_) >> p & 1;
      if (entry || v || b) {
        changed++;
        which = p;
        if (v && !(valid >> p & 1)) fail("profile " + std::to_string(p) + " lost its valid bit");
        if (!(valid >> p & 1)) fail("entry " + std::to_string(p) + " changed without valid");
        if (encoder_ && !b) fail("entry " + std::to_string(p) + " switched without its bank");
        if (!encoder_ && b) fail("bank switched in a build without the encoder");
      }
    }
    if (changed > 1) fail("more than one profile switched in a clock");
    if (changed == 1) switches_.push_back({cycles_, which});
    prev_profiles_ = now;
    prev_valid_ = valid;
    prev_bank_ = bank;
  }

  Vtb_regs dut_;
  std::mt19937 rng_;
  Field field_;
  bool encoder_ = false;
  bool erasure_ = false;
  bool random_reads_ = false;
  uint64_t cycles_ = 0;
  std::string error_;
  std::array<std::map<int, GenWord>, 2> mem_;
  std::vector<Write> writes_;
  std::vector<Switch> switches_;
  std::array<Profile, kProfiles> prev_profiles_;
  bool prev_profiles_valid_ = false;
  uint32_t prev_valid_ = 0;
  uint32_t prev_bank_ = 0;
  int stats_clears_ = 0;

 public:
  uint64_t accesses_ = 0;
  uint64_t write_stalls_ = 0;
};

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// A trial word that keeps every rule for the code of p, its caps often at
// the largest radius of their trial
Trial valid_trial(Bench &b, const Profile &p) {
  int least = 32;
  for (int r = 0; r < p.rows; r++) least = std::min(least, p.length - p.dim[r]);
  Trial t;
  t.count = std::min(b.pick(0, kTrials), least);
  std::vector<int> erase;
  for (int e = 1; e <= least; e++) erase.push_back(e);
  std::shuffle(erase.begin(), erase.end(), b.rng());
  erase.resize(t.count);
  std::sort(erase.begin(), erase.end());
  tkm::Profile m = model_profile(p);
  for (int k = 1; k <= t.count; k++) {
    t.erase[k - 1] = erase[k - 1];
    m.trial.erase[k - 1] = erase[k - 1];
    const int most = tkm::trial_t_max(m, k);
    t.cap[k - 1] = b.chance(0.5) ? most : b.pick(0, most);
  }
  for (int k = t.count + 1; k <= kTrials; k++) {
    t.erase[k - 1] = b.pick(0, 63);
    t.cap[k - 1] = b.pick(0, 63);
  }
  return t;
}

Profile valid_profile(Bench &b, int rows) {
  Profile p;
  p.rows = rows;
  p.length = b.pick(33, 255);
  for (int r = 0; r < kRows; r++) p.dim[r] = p.length - b.pick(1, 32);
  p.dim[b.pick(0, rows - 1)] = p.length - (b.chance(0.5) ? 1 : 32);
  int sum = 0;
  int max_dim = 0;
  for (int r = 0; r < rows; r++) {
    sum += p.length - p.dim[r];
    max_dim = std::max(max_dim, p.dim[r]);
  }
  p.cap = b.pick(0, std::min(sum / (rows + 1), p.length - max_dim));
  p.erasure_en = b.pick(0, 1);
  p.policy = b.pick(0, 2);
  p.trial = valid_trial(b, p);
  return p;
}

// Commits and checks the generator words and the switch of the entry
void commit_checked(Bench &b, int id, const Profile &staged) {
  const Profile p = b.applied(staged);
  const int idle = b.encoder() ? 1 - b.bank(id) : 0;
  b.clear_writes();
  b.clear_switches();
  b.stage(staged);
  b.write(TK_IRS_COMMIT, uint32_t(id));
  const uint32_t status = b.wait_commit();
  const std::string where = "commit of profile " + std::to_string(id) + " (" + hex(cfg_word(p)) +
                            " " + hex(dim_word(p, 0)) + " " + hex(dim_word(p, 1)) + " " +
                            hex(trial0_word(p.trial)) + " " + hex(trial1_word(p.trial)) + ")";
  b.require(b.status_reason(status) == 0, where + " refused with reason " +
                                              std::to_string(b.status_reason(status)));
  b.require(b.entry(id) == p, where + ": entry differs from the staged profile");
  b.require(b.valid(id), where + ": not valid");
  b.require(b.switches().size() == 1, where + ": " + std::to_string(b.switches().size()) +
                                          " switches");
  b.expect(TK_IRS_PROF_CFG(id), cfg_word(p) | TK_IRS_CFG_VALID_MASK, where + ": PROF_CFG");
  b.expect(TK_IRS_PROF_DIM0(id), dim_word(p, 0), where + ": PROF_DIM0");
  b.expect(TK_IRS_PROF_DIM1(id), dim_word(p, 1), where + ": PROF_DIM1");
  b.expect(TK_IRS_PROF_TRIAL0(id), trial0_word(p.trial), where + ": PROF_TRIAL0");
  b.expect(TK_IRS_PROF_TRIAL1(id), trial1_word(p.trial), where + ": PROF_TRIAL1");

  if (!b.encoder()) {
    b.require(b.writes().empty(), where + ": generator written without the encoder");
    return;
  }
  b.require(b.bank(id) == idle, where + ": bank did not switch to the written one");
  b.require(int(b.writes().size()) == 2 * p.rows,
            where + ": " + std::to_string(b.writes().size()) + " generator writes for " +
                std::to_string(p.rows) + " rows");
  for (const auto &w : b.writes()) {
    b.require(w.bank == idle && (w.addr >> 4) == id, where + ": write outside its bank");
    b.require(b.switches().empty() || w.cycle < b.switches().front().cycle,
              where + ": write after the switch");
  }
  for (int r = 0; r < p.rows && !b.failed(); r++) {
    const auto words = expand(b.field(), p.length, p.dim[r]);
    for (int h = 0; h < 2; h++) {
      const GenWord seen = b.read_gen(idle, id << 4 | r << 1 | h);
      if (seen != words[h]) {
        char text[200];
        std::snprintf(text, sizeof(text),
                      "%s: row %d (N %d, K %d) half %d reads %08x%08x%08x%08x, expected "
                      "%08x%08x%08x%08x",
                      where.c_str(), r, p.length, p.dim[r], h, seen[3], seen[2], seen[1], seen[0],
                      words[h][3], words[h][2], words[h][1], words[h][0]);
        b.fail(text);
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
void test_reset(Bench &b) {
  b.expect(TK_IRS_ID, TK_IRS_ID_VALUE, "ID");
  const uint32_t build = b.read(TK_IRS_BUILD);
  b.require((build >> TK_IRS_BUILD_VERSION_SHIFT) == TK_IRS_VERSION_VALUE, "BUILD.VERSION");
  for (uint32_t addr : {TK_IRS_CTRL, TK_IRS_STATUS, TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ENABLE,
                        TK_IRS_STAGE_CFG, TK_IRS_STAGE_DIM0, TK_IRS_STAGE_DIM1, TK_IRS_COMMIT,
                        TK_IRS_STAGE_TRIAL0, TK_IRS_STAGE_TRIAL1, TK_IRS_HDR_TRIAL0,
                        TK_IRS_HDR_TRIAL1}) {
    b.expect(addr, 0, "reset value of " + hex(addr));
  }
  b.require(b.hdr_trial() == Trial(), "hdr_trial_o after reset");
  for (int p = 0; p < kProfiles; p++) {
    b.expect(TK_IRS_PROF_CFG(p), 0, "PROF_CFG after reset");
    b.expect(TK_IRS_PROF_TRIAL0(p), 0, "PROF_TRIAL0 after reset");
    b.expect(TK_IRS_PROF_TRIAL1(p), 0, "PROF_TRIAL1 after reset");
    b.require(b.entry(p).trial == Trial(), "trials_o after reset");
    b.require(!b.valid(p) && b.bank(p) == 0, "profile valid or bank set after reset");
  }
}

// Every refusal reason, directed and random, leaves the entry alone
void test_refusals(Bench &b) {
  const int id = 4;
  Profile base;
  base.rows = 2;
  base.length = 64;
  base.dim = {48, 50, 1, 2, 3, 4, 5, 6};
  base.cap = 5;
  commit_checked(b, id, base);

  std::vector<std::pair<Profile, int>> cases;
  auto add = [&](Profile p, int reason) { cases.push_back({p, reason}); };
  Profile p = base;
  p.rows = 0;
  add(p, TK_IRS_REASON_ROWS);
  p.rows = 9;
  add(p, TK_IRS_REASON_ROWS);
  p = base;
  p.length = 31;
  p.dim = {20, 20};
  add(p, TK_IRS_REASON_LENGTH);
  for (int r = 0; r < kRows; r++) {
    p = base;
    p.rows = 8;
    p.length = 255;
    p.dim.fill(223);
    p.dim[r] = 0;
    add(p, TK_IRS_REASON_DIM);
  }
  p = base;
  p.dim[1] = 64;
  add(p, TK_IRS_REASON_DIM);
  p = base;
  p.length = 255;
  p.dim = {223, 222};
  add(p, TK_IRS_REASON_PARITY);
  p = base;
  p.rows = 1;
  p.length = 255;
  p.dim = {223};
  p.cap = 17;
  add(p, TK_IRS_REASON_CAP_SUM);
  p = base;
  p.rows = 8;
  p.length = 255;
  p.dim.fill(223);
  p.dim[6] = 250;
  p.cap = 6;
  add(p, TK_IRS_REASON_CAP_MAX);
  p = base;
  p.policy = 3;
  add(p, TK_IRS_REASON_POLICY);
  for (int i = 0; i < 300; i++) {
    p.rows = b.pick(0, 15);
    p.length = b.chance(0.1) ? b.pick(0, 40) : b.pick(32, 255);
    for (int r = 0; r < kRows; r++) p.dim[r] = b.chance(0.8) ? p.length - b.pick(1, 33) : b.pick(0, 255);
    for (int r = 0; r < kRows; r++) p.dim[r] &= 0xFF;
    p.cap = b.pick(0, 20);
    p.erasure_en = b.pick(0, 1);
    p.policy = b.pick(0, 3);
    add(p, validate(p));
  }

  Profile committed = b.applied(base);
  int refused = 0;
  for (const auto &item : cases) {
    if (b.failed()) break;
    if (item.second == 0) {
      commit_checked(b, id, item.first);
      committed = b.applied(item.first);
      continue;
    }
    refused++;
    b.clear_writes();
    b.clear_switches();
    b.stage(item.first);
    b.write(TK_IRS_COMMIT, id);
    const uint32_t status = b.wait_commit();
    const int reason = b.status_reason(status);
    if (reason != item.second) {
      b.fail("commit of " + hex(cfg_word(item.first)) + " " + hex(dim_word(item.first, 0)) + " " +
             hex(dim_word(item.first, 1)) + " gave reason " + std::to_string(reason) +
             ", expected " + std::to_string(item.second));
    }
    b.require(b.read(TK_IRS_IRQ_STATUS) & TK_IRS_IRQ_REFUSED_MASK, "IRQ_STATUS.REFUSED clear");
    b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
    b.require(b.entry(id) == committed && b.switches().empty(), "refused commit changed the entry");
    b.require(b.writes().empty(), "refused commit wrote the generator table");
  }
  std::printf("regs_unit: %zu commits checked, %d refused\n", cases.size(), refused);
}

// A COMMIT write during a commit is refused with reason 8, and the first one lands
void test_busy(Bench &b) {
  Profile a = valid_profile(b, 8);
  Profile c = valid_profile(b, 3);
  b.clear_switches();
  b.stage(a);
  b.write(TK_IRS_COMMIT, 7);
  b.write(TK_IRS_COMMIT, 8);
  b.require(b.read(TK_IRS_IRQ_STATUS) & TK_IRS_IRQ_REFUSED_MASK, "collision: IRQ_STATUS.REFUSED");
  if (b.encoder()) {
    b.stage(c);
    b.write(TK_IRS_COMMIT, 9);
  }
  const uint32_t status = b.wait_commit();
  b.require(b.status_reason(status) == TK_IRS_REASON_BUSY,
            "collision: reason " + std::to_string(b.status_reason(status)) + ", expected 8");
  b.require(b.entry(7) == b.applied(a) && b.valid(7),
            "collision: the running commit did not land");
  b.require(!b.valid(8) && !b.valid(9), "collision: a refused commit landed");
  b.require(b.switches().size() == 1, "collision: switches");
  b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);

  // The next commit clears REFUSED
  commit_checked(b, 8, c);
  b.require(b.status_reason(b.read(TK_IRS_STATUS)) == 0, "REFUSED left set by a good commit");
}

// Staging writes right after COMMIT never reach the profile being committed
void test_staging_copy(Bench &b) {
  for (int round = 0; round < 8 && !b.failed(); round++) {
    const int id = b.pick(0, 15);
    Profile a = valid_profile(b, b.pick(1, 8));
    Profile c = valid_profile(b, b.pick(1, 8));
    b.stage(a);
    b.write(TK_IRS_COMMIT, id);
    b.stage(c);
    b.wait_commit();
    b.require(b.entry(id) == b.applied(a),
              "staging copy: entry is not the profile staged at COMMIT");
    b.expect(TK_IRS_PROF_CFG(id), cfg_word(b.applied(a)) | TK_IRS_CFG_VALID_MASK,
             "staging copy: PROF_CFG");
    b.expect(TK_IRS_PROF_TRIAL0(id), trial0_word(b.applied(a).trial),
             "staging copy: PROF_TRIAL0");
    b.expect(TK_IRS_STAGE_CFG, cfg_word(b.applied(c)), "staging copy: STAGE_CFG");
    b.expect(TK_IRS_STAGE_TRIAL1, trial1_word(b.applied(c).trial), "staging copy: STAGE_TRIAL1");
    b.write(TK_IRS_COMMIT, (id + 1) % kProfiles);
    b.wait_commit();
    b.require(b.entry((id + 1) % kProfiles) == b.applied(c), "staging copy: second entry");
  }
}

// Random profiles over every l, with parity 1 and 32 rows, under read traffic
void test_generators(Bench &b, int rounds) {
  b.set_reads(true);
  for (int rows = 1; rows <= kRows; rows++) {
    for (int i = 0; i < rounds && !b.failed(); i++) {
      Profile p = valid_profile(b, rows);
      if (i == 0) {
        p.length = 255;
        for (int r = 0; r < rows; r++) p.dim[r] = r % 2 ? 223 : 254;
        p.cap = 0;
        p.trial = valid_trial(b, p);
      }
      commit_checked(b, b.pick(0, 15), p);
    }
  }
  b.set_reads(false);
}

// The commit waits while the idle bank is busy, then switches in one clock
void test_bank_wait(Bench &b) {
  if (!b.encoder()) return;
  for (int round = 0; round < 6 && !b.failed(); round++) {
    const int id = b.pick(0, 15);
    const int idle = 1 - b.bank(id);
    const Profile before = b.entry(id);
    const bool was_valid = b.valid(id);
    Profile p = valid_profile(b, b.pick(1, 8));
    b.clear_writes();
    b.clear_switches();
    b.set_busy(id, idle, true);
    b.set_busy(id, 1 - idle, round % 2);
    b.set_busy((id + 1) % kProfiles, 0, true);
    b.stage(p);
    b.write(TK_IRS_COMMIT, id);
    const int hold = b.pick(50, 600);
    b.run(hold);
    const uint32_t status = b.read(TK_IRS_STATUS);
    b.require(status & TK_IRS_STATUS_COMMIT_BUSY_MASK, "bank wait: COMMIT_BUSY clear");
    b.require(b.writes().empty(), "bank wait: written while the idle bank is busy");
    b.require(b.switches().empty() && b.entry(id) == before && b.valid(id) == was_valid,
              "bank wait: switched while the idle bank is busy");
    b.set_busy(id, idle, false);
    b.wait_commit();
    b.clear_busy();
    b.require(b.switches().size() == 1 && b.entry(id) == b.applied(p) && b.bank(id) == idle,
              "bank wait: no single switch after the bank was free");
    b.require(int(b.writes().size()) == 2 * p.rows, "bank wait: writes");
  }

  // A busy active bank does not hold the commit
  const int id = 12;
  b.clear_switches();
  b.set_busy(id, b.bank(id), true);
  Profile p = valid_profile(b, 4);
  b.stage(p);
  b.write(TK_IRS_COMMIT, id);
  b.wait_commit();
  b.clear_busy();
  b.require(b.entry(id) == b.applied(p), "a busy active bank held the commit");
}

// -----------------------------------------------------------------------------
// Trial words
// -----------------------------------------------------------------------------
// Commits p and checks the reason, the entry and the interrupt
void commit_expect(Bench &b, int id, const Profile &p, int expected, const std::string &what) {
  if (b.failed()) return;
  if (expected == 0) {
    commit_checked(b, id, p);
    if (b.failed()) b.fail(what + ": " + b.error());
    return;
  }
  const Profile before = b.entry(id);
  const bool was_valid = b.valid(id);
  b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
  b.clear_switches();
  b.clear_writes();
  b.stage(p);
  b.write(TK_IRS_COMMIT, uint32_t(id));
  const int reason = b.status_reason(b.wait_commit());
  b.require(reason == expected, what + ": reason " + std::to_string(reason) + ", expected " +
                                    std::to_string(expected));
  b.require(b.read(TK_IRS_IRQ_STATUS) & TK_IRS_IRQ_REFUSED_MASK, what + ": IRQ_STATUS.REFUSED");
  b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_REFUSED_MASK);
  b.require(b.switches().empty() && b.writes().empty() && b.entry(id) == before &&
                b.valid(id) == was_valid,
            what + ": refused commit changed the entry");
  if (was_valid) {
    b.expect(TK_IRS_PROF_TRIAL0(id), trial0_word(before.trial), what + ": PROF_TRIAL0 kept");
    b.expect(TK_IRS_PROF_TRIAL1(id), trial1_word(before.trial), what + ": PROF_TRIAL1 kept");
  }
}

Trial make_trial(int count, std::array<int, kTrials> erase, std::array<int, kTrials> cap) {
  Trial t;
  t.count = count;
  t.erase = erase;
  t.cap = cap;
  return t;
}

// Rule 9 at the edge of each of its rules, on rows of different K
void test_trial_rules(Bench &b) {
  const int id = 11;
  const int trial = b.erasure() ? TK_IRS_REASON_TRIAL : 0;

  // l = 3, N = 100, N - K of 20, 10 and 30: sum 60, least 10. t_max_k is 8,
  // 6 and 4 for e of 2, 4 and 6. Rows 3 to 7 have N - K = 1 and are not
  // checked.
  Profile p;
  p.rows = 3;
  p.length = 100;
  p.dim = {80, 90, 70, 99, 99, 99, 99, 99};
  p.cap = 10;
  p.trial = make_trial(3, {2, 4, 6}, {8, 6, 4});
  std::vector<std::pair<Profile, int>> cases;
  auto add = [&](const Profile &q, int reason) { cases.push_back({q, reason}); };
  add(p, 0);

  // a: e_1 above 0, each e_k above the one before
  Profile q = p;
  q.trial.erase = {0, 4, 6};
  add(q, trial);
  q.trial.erase = {2, 2, 6};
  add(q, trial);
  q.trial.erase = {2, 4, 3};
  q.trial.cap = {8, 6, 0};
  add(q, trial);
  q = p;
  q.trial.count = 1;
  q.trial.erase = {0, 0, 0};
  q.trial.cap = {0, 0, 0};
  add(q, trial);

  // b: e_k at most 32, with every row's N - K at 32
  Profile wide;
  wide.rows = 2;
  wide.length = 255;
  wide.dim = {223, 223, 1, 1, 1, 1, 1, 1};
  wide.cap = 21;
  wide.trial = make_trial(1, {32, 0, 0}, {0, 0, 0});
  add(wide, 0);
  wide.trial = make_trial(2, {31, 32, 0}, {0, 0, 0});
  add(wide, 0);
  wide.trial = make_trial(2, {31, 33, 0}, {0, 0, 0});
  add(wide, trial);
  wide.trial = make_trial(1, {63, 0, 0}, {0, 0, 0});
  add(wide, trial);

  // c: e_k at most N - K of every row, the least being row 1
  q = p;
  q.trial.erase = {2, 4, 10};
  q.trial.cap = {8, 6, 0};
  add(q, 0);
  q.trial.erase = {2, 4, 11};
  add(q, trial);
  q.trial.erase = {11, 12, 13};
  q.trial.cap = {0, 0, 0};
  add(q, trial);

  // d: c_k (l + 1) at most the sum of N - K_r - e_k, with N - K of 20 in
  // every row: e = 2 gives floor(54 / 4) = 13 against 18 for rule e
  Profile even = p;
  even.dim = {80, 80, 80, 99, 99, 99, 99, 99};
  even.trial = make_trial(1, {2, 0, 0}, {13, 0, 0});
  add(even, 0);
  even.trial.cap[0] = 14;
  add(even, trial);
  even.trial = make_trial(3, {1, 2, 3}, {14, 13, 12});
  add(even, 0);
  even.trial.cap = {14, 13, 13};
  add(even, trial);
  even.trial.cap = {15, 13, 12};
  add(even, trial);

  // e: c_k at most N - K_r - e_k, with N - K of 30, 30 and 4: e = 2 gives 2
  // against 14 for rule d
  Profile uneven = p;
  uneven.dim = {70, 70, 96, 99, 99, 99, 99, 99};
  uneven.cap = 4;
  uneven.trial = make_trial(2, {1, 2, 0}, {3, 2, 0});
  add(uneven, 0);
  uneven.trial.cap = {3, 3, 0};
  add(uneven, trial);
  uneven.trial.cap = {4, 2, 0};
  add(uneven, trial);

  // Trials past TRIALS are stored as written, unchecked
  q = p;
  q.trial = make_trial(1, {2, 0, 63}, {8, 63, 63});
  add(q, 0);
  q.trial = make_trial(0, {0, 63, 1}, {63, 0, 63});
  add(q, 0);
  q.trial = make_trial(2, {2, 4, 1}, {8, 6, 63});
  add(q, 0);
  q.trial = make_trial(2, {2, 4, 1}, {8, 7, 63});
  add(q, trial);

  // Reasons 1 to 7 come first
  q = p;
  q.trial.erase = {0, 0, 0};
  q.cap = 16;
  add(q, TK_IRS_REASON_CAP_SUM);
  q.cap = 11;
  add(q, TK_IRS_REASON_CAP_MAX);
  q.cap = 0;
  q.policy = 3;
  add(q, TK_IRS_REASON_POLICY);
  q.policy = 0;
  q.rows = 0;
  add(q, TK_IRS_REASON_ROWS);

  for (const auto &item : cases) {
    if (b.failed()) break;
    const int model = validate_trial(item.first, b.erasure());
    if (model != item.second) {
      b.fail("trial case " + hex(trial0_word(item.first.trial)) + " " +
             hex(trial1_word(item.first.trial)) + ": model gives " + std::to_string(model) +
             ", table " + std::to_string(item.second));
      break;
    }
    commit_expect(b, id, item.first, item.second,
                  "trial case " + hex(trial0_word(item.first.trial)) + " " +
                      hex(trial1_word(item.first.trial)));
  }
  std::printf("regs_unit: %zu directed trial words\n", cases.size());
}

// Random trial words near the edges of their rules, checked against the model
void test_trial_random(Bench &b, int rounds) {
  int refused = 0;
  for (int i = 0; i < rounds && !b.failed(); i++) {
    Profile p = valid_profile(b, b.pick(1, 8));
    if (b.chance(0.05)) p.cap = b.pick(0, 63);
    Trial &t = p.trial;
    switch (b.pick(0, 5)) {
      case 0:
        t.cap[b.pick(0, kTrials - 1)] += b.pick(1, 2);
        break;
      case 1:
        t.erase[b.pick(0, kTrials - 1)] += b.pick(-2, 2);
        break;
      case 2: {
        const int r = b.pick(0, p.rows - 1);
        p.dim[r] = std::min(p.length - 1, p.dim[r] + b.pick(1, 3));
        break;
      }
      case 3:
        t.count = b.pick(0, kTrials);
        break;
      case 4:
        for (int k = 0; k < kTrials; k++) {
          t.erase[k] = b.pick(0, 40);
          t.cap[k] = b.pick(0, 20);
        }
        t.count = kTrials;
        break;
      default:
        break;
    }
    for (int k = 0; k < kTrials; k++) {
      t.erase[k] = std::clamp(t.erase[k], 0, 63);
      t.cap[k] = std::min(t.cap[k], 63);
    }
    const int expected = validate_trial(p, b.erasure());
    if (expected < 0) {
      b.fail("model and bench disagree on reasons 1 to 7");
      break;
    }
    if (expected != 0) refused++;
    commit_expect(b, b.pick(0, kProfiles - 1), p, expected,
                  "random trial word " + hex(trial0_word(t)) + " " + hex(trial1_word(t)) +
                      " on " + hex(cfg_word(p)) + " " + hex(dim_word(p, 0)) + " " +
                      hex(dim_word(p, 1)));
  }
  std::printf("regs_unit: %d random trial words, %d refused\n", rounds, refused);
}

// Trial registers read back their fields, reserved bits 0, and 0 in a build
// without erasures; the committed page decodes on its own
void test_trial_registers(Bench &b) {
  for (int i = 0; i < 40 && !b.failed(); i++) {
    const uint32_t w0 = uint32_t(b.pick(0, 0x7FFFFFFF)) << 1 | uint32_t(b.pick(0, 1));
    const uint32_t w1 = uint32_t(b.pick(0, 0x7FFFFFFF)) << 1 | uint32_t(b.pick(0, 1));
    const uint32_t m0 = TK_IRS_TRIAL0_TRIALS_MASK | TK_IRS_TRIAL0_E_MASK(1) |
                        TK_IRS_TRIAL0_E_MASK(2) | TK_IRS_TRIAL0_E_MASK(3);
    const uint32_t m1 = TK_IRS_TRIAL1_C_MASK(1) | TK_IRS_TRIAL1_C_MASK(2) |
                        TK_IRS_TRIAL1_C_MASK(3);
    const uint32_t keep0 = b.erasure() ? w0 & m0 : 0;
    const uint32_t keep1 = b.erasure() ? w1 & m1 : 0;
    b.write(TK_IRS_HDR_TRIAL0, w0);
    b.write(TK_IRS_HDR_TRIAL1, w1);
    b.write(TK_IRS_STAGE_TRIAL0, w1);
    b.write(TK_IRS_STAGE_TRIAL1, w0);
    b.expect(TK_IRS_HDR_TRIAL0, keep0, "HDR_TRIAL0");
    b.expect(TK_IRS_HDR_TRIAL1, keep1, "HDR_TRIAL1");
    b.expect(TK_IRS_STAGE_TRIAL0, b.erasure() ? w1 & m0 : 0, "STAGE_TRIAL0");
    b.expect(TK_IRS_STAGE_TRIAL1, b.erasure() ? w0 & m1 : 0, "STAGE_TRIAL1");
    b.require(b.hdr_trial() == trial_from_words(keep0, keep1), "hdr_trial_o");
  }
  b.write(TK_IRS_HDR_TRIAL0, 0);
  b.write(TK_IRS_HDR_TRIAL1, 0);

  // Free words of both profile pages, and writes to the read-only page
  for (int p = 0; p < kProfiles && !b.failed(); p++) {
    const uint32_t word0 = trial0_word(b.entry(p).trial);
    const uint32_t word1 = trial1_word(b.entry(p).trial);
    b.write(TK_IRS_PROF_TRIAL0(p), 0xFFFFFFFFu);
    b.write(TK_IRS_PROF_TRIAL1(p), 0xFFFFFFFFu);
    b.expect(TK_IRS_PROF_TRIAL0(p), word0, "PROF_TRIAL0 after a write");
    b.expect(TK_IRS_PROF_TRIAL1(p), word1, "PROF_TRIAL1 after a write");
    b.expect(TK_IRS_PROF_TRIAL0(p) + 0x8u, 0, "free word 0x408 + 16p");
    b.expect(TK_IRS_PROF_TRIAL0(p) + 0xCu, 0, "free word 0x40C + 16p");
    b.expect(TK_IRS_PROF_CFG(p) + 0xCu, 0, "free word 0x10C + 16p");
    b.expect(TK_IRS_PROF_TRIAL0(p) + 0x2u, word0, "PROF_TRIAL0, byte address bits ignored");
  }
  for (uint32_t addr : {0x03Cu, 0x0FCu, 0x3FCu, 0x500u, 0x504u, 0x800u, 0xC00u, 0xFFCu}) {
    b.expect(addr, 0, "unmapped " + hex(addr));
  }
  b.require(!b.irq() && !(b.read(TK_IRS_IRQ_STATUS) & TK_IRS_IRQ_REFUSED_MASK),
            "trial register writes raised an interrupt");
}

// IRQ status, enable, W1C and the output
void test_irq(Bench &b) {
  b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);
  b.write(TK_IRS_IRQ_ENABLE, 0);
  b.expect(TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS cleared");
  b.pulse_event(TK_IRS_OUTCOME_FAILED, TK_IRS_CAUSE_CONSISTENT, 5);
  b.pulse_event(TK_IRS_OUTCOME_SHORT, 0, 0);
  b.pulse_event(TK_IRS_OUTCOME_CLEAN, 0, 0);
  b.expect(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_DEC_FAIL_MASK | TK_IRS_IRQ_LEN_ERR_MASK,
           "IRQ_STATUS after failed and short");
  b.pulse_event(TK_IRS_OUTCOME_PROFILE, 0, 0);
  b.pulse_enc_len_err();
  b.pulse_saturated();
  b.expect(TK_IRS_IRQ_STATUS,
           TK_IRS_IRQ_DEC_FAIL_MASK | TK_IRS_IRQ_LEN_ERR_MASK | TK_IRS_IRQ_PROF_ERR_MASK |
               TK_IRS_IRQ_ENC_LEN_ERR_MASK | TK_IRS_IRQ_SATURATED_MASK,
           "IRQ_STATUS after profile, encoder length and saturation");
  b.require(!b.irq(), "irq_o with nothing enabled");
  b.write(TK_IRS_IRQ_ENABLE, TK_IRS_IRQ_ENC_LEN_ERR_MASK);
  b.require(b.irq(), "irq_o low with ENC_LEN_ERR enabled");
  b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ENC_LEN_ERR_MASK);
  b.require(!b.irq(), "irq_o high after W1C");
  b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);
  b.expect(TK_IRS_IRQ_STATUS, 0, "IRQ_STATUS after W1C of every bit");
  b.pulse_event(TK_IRS_OUTCOME_LONG, 0, 0);
  b.expect(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_LEN_ERR_MASK, "IRQ_STATUS after long");
  b.write(TK_IRS_IRQ_STATUS, TK_IRS_IRQ_ALL_MASK);

  const int before = b.stats_clears();
  b.write(TK_IRS_CTRL, TK_IRS_CTRL_STATS_CLEAR_MASK);
  b.require(b.stats_clears() == before + 1, "STATS_CLEAR is not a one-clock pulse");
  b.expect(TK_IRS_CTRL, 0, "CTRL reads 0");
  b.write(TK_IRS_IRQ_ENABLE, 0);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char *plus = Verilated::commandArgsPlusMatch("seed=");
  if (plus && *plus) seed = uint32_t(std::strtoul(plus + 6, nullptr, 10));

  Bench bench(seed);
  bench.reset();
  test_reset(bench);
  if (!bench.failed()) test_refusals(bench);
  if (!bench.failed()) test_busy(bench);
  if (!bench.failed()) test_staging_copy(bench);
  if (!bench.failed()) test_generators(bench, 12);
  if (!bench.failed()) test_bank_wait(bench);
  if (!bench.failed()) test_irq(bench);
  if (!bench.failed()) test_trial_rules(bench);
  if (!bench.failed()) test_trial_random(bench, 600);
  if (!bench.failed()) test_trial_registers(bench);
  if (!bench.failed()) {
    bench.reset();
    test_reset(bench);
  }

  std::printf("regs_unit: seed %u, encoder %d, erasure %d, %llu cycles, %llu accesses, "
              "%llu write stalls\n",
              seed, int(bench.encoder()), int(bench.erasure()), (unsigned long long)bench.cycles(),
              (unsigned long long)bench.accesses_, (unsigned long long)bench.write_stalls_);
  if (bench.failed()) {
    std::printf("TEST regs_unit: FAIL %s\n", bench.error().c_str());
    return 1;
  }
  std::printf("TEST regs_unit: PASS\n");
  return 0;
}
