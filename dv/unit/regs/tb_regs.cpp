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
#include "verilated.h"

namespace {

constexpr int kProfiles   = 16;
constexpr int kRows       = 8;
constexpr int kProfileW   = 85;
constexpr int kGenWords   = 4;
constexpr int kCommitWait = 2000;

using GenWord = std::array<uint32_t, kGenWords>;

// -----------------------------------------------------------------------------
// Profiles and the software checks
// -----------------------------------------------------------------------------
struct Profile {
  int rows = 1;
  int length = 32;
  int cap = 0;
  int erasure_en = 0;
  int policy = 0;
  std::array<int, kRows> dim = {};

  bool operator==(const Profile &o) const {
    return rows == o.rows && length == o.length && cap == o.cap && erasure_en == o.erasure_en &&
           policy == o.policy && dim == o.dim;
  }
};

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
  explicit Bench(uint32_t seed) : rng_(seed), field_(0x11D) {
    dut_.clk_i = 0;
    dut_.rst_ni = 0;
    idle();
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

  static int bits(const VlWide<43> &wide, int lsb, int width) {
    int value = 0;
    for (int i = 0; i < width; i++) {
      const int b = lsb + i;
      value |= int(wide[b / 32] >> (b % 32) & 1u) << i;
    }
    return value;
  }

  Profile decode(int p) const {
    const int base = kProfileW * p;
    Profile prof;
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
  return p;
}

// Commits and checks the generator words and the switch of the entry
void commit_checked(Bench &b, int id, const Profile &p) {
  const int idle = b.encoder() ? 1 - b.bank(id) : 0;
  b.clear_writes();
  b.clear_switches();
  b.stage(p);
  b.write(TK_IRS_COMMIT, uint32_t(id));
  const uint32_t status = b.wait_commit();
  const std::string where = "commit of profile " + std::to_string(id);
  b.require(b.status_reason(status) == 0, where + " refused with reason " +
                                              std::to_string(b.status_reason(status)));
  b.require(b.entry(id) == p, where + ": entry differs from the staged profile");
  b.require(b.valid(id), where + ": not valid");
  b.require(b.switches().size() == 1, where + ": " + std::to_string(b.switches().size()) +
                                          " switches");
  b.expect(TK_IRS_PROF_CFG(id), cfg_word(p) | TK_IRS_CFG_VALID_MASK, where + ": PROF_CFG");
  b.expect(TK_IRS_PROF_DIM0(id), dim_word(p, 0), where + ": PROF_DIM0");
  b.expect(TK_IRS_PROF_DIM1(id), dim_word(p, 1), where + ": PROF_DIM1");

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
                        TK_IRS_STAGE_CFG, TK_IRS_STAGE_DIM0, TK_IRS_STAGE_DIM1, TK_IRS_COMMIT}) {
    b.expect(addr, 0, "reset value of " + hex(addr));
  }
  for (int p = 0; p < kProfiles; p++) {
    b.expect(TK_IRS_PROF_CFG(p), 0, "PROF_CFG after reset");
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

  Profile committed = base;
  int refused = 0;
  for (const auto &item : cases) {
    if (b.failed()) break;
    if (item.second == 0) {
      commit_checked(b, id, item.first);
      committed = item.first;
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
  b.require(b.entry(7) == a && b.valid(7), "collision: the running commit did not land");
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
    b.require(b.entry(id) == a, "staging copy: entry is not the profile staged at COMMIT");
    b.expect(TK_IRS_PROF_CFG(id), cfg_word(a) | TK_IRS_CFG_VALID_MASK, "staging copy: PROF_CFG");
    b.expect(TK_IRS_STAGE_CFG, cfg_word(c), "staging copy: STAGE_CFG");
    b.write(TK_IRS_COMMIT, (id + 1) % kProfiles);
    b.wait_commit();
    b.require(b.entry((id + 1) % kProfiles) == c, "staging copy: second entry");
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
    b.require(b.switches().size() == 1 && b.entry(id) == p && b.bank(id) == idle,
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
  b.require(b.entry(id) == p, "a busy active bank held the commit");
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
  if (!bench.failed()) {
    bench.reset();
    test_reset(bench);
  }

  std::printf("regs_unit: seed %u, encoder %d, %llu cycles, %llu accesses, %llu write stalls\n",
              seed, int(bench.encoder()), (unsigned long long)bench.cycles(),
              (unsigned long long)bench.accesses_, (unsigned long long)bench.write_stalls_);
  if (bench.failed()) {
    std::printf("TEST regs_unit: FAIL %s\n", bench.error().c_str());
    return 1;
  }
  std::printf("TEST regs_unit: PASS\n");
  return 0;
}
