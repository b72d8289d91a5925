// Unit testbench for qn_dma with the shared AXI memory model and a scratchpad model

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vqn_dma.h"
#include "qn_axi_mem.h"
#include "verilated.h"

namespace {

constexpr int kSpadWords = 8192;
constexpr int kSpadReadLatency = 4;
constexpr uint64_t kUnitBytes = 32;
constexpr uint64_t kPageUnits = 128;
constexpr int kTagCount = 8;

enum Opcode { kLoad = 1, kLoadCvt = 2, kStore = 3, kStoreCvt = 4 };
enum Format { kBf16 = 0, kFp32 = 1, kRaw = 2 };
enum Resp { kOkay = 0, kSlverr = 2, kDecerr = 3 };

using Word = std::array<uint32_t, 8>;

// memory areas, in 32-byte units
constexpr uint64_t kLoadArea = 0x0100000000ull / kUnitBytes;
constexpr uint64_t kStoreArea = 0x0200000000ull / kUnitBytes;
constexpr uint64_t kRingArea = 0x0300000000ull / kUnitBytes;
constexpr uint64_t kRecordArea = 0x0400000000ull / kUnitBytes;
constexpr uint64_t kTopUnit = (1ull << 35) - 1;

struct Cmd {
  int op = kLoad;
  int fmt = kRaw;
  int len0 = 0, len1 = 0, len2 = 0;
  int spad = 0, sstr1 = 0, sstr2 = 0;
  uint64_t mem = 0;
  uint32_t mstr1 = 0, mstr2 = 0;

  // filled in by the reference
  int tag = 0;
  int err = kOkay;
  int err_other = kOkay;
  std::vector<std::pair<int, Word>> spad_out;
  std::vector<std::pair<uint64_t, Word>> mem_out;
  uint64_t bursts = 0;

  bool load() const { return op == kLoad || op == kLoadCvt; }
  bool cvt() const { return op == kLoadCvt || op == kStoreCvt; }
  int row_beats() const { return (len0 + 1) * (cvt() ? 2 : 1); }
  int spad_last() const { return spad + len2 * sstr2 + len1 * sstr1 + len0; }
  uint64_t mem_last() const {
    return mem + uint64_t(len2) * mstr2 + uint64_t(len1) * mstr1 + uint64_t(row_beats() - 1);
  }
  int words() const { return (len0 + 1) * (len1 + 1) * (len2 + 1); }
};

struct Fetch {
  uint64_t addr;
  int beats;
};

struct Record {
  uint64_t addr;
  Word data;
  int err;
};

struct ErrorRange {
  uint64_t lo;
  uint64_t hi;
  int resp;
  bool reads;
  bool writes;
};

// numerics
uint16_t f32_to_bf16(uint32_t x) {
  if ((x & 0x7F800000u) == 0x7F800000u && (x & 0x007FFFFFu)) return 0x7FC0;
  uint32_t lsb = (x >> 16) & 1u;
  return uint16_t((x + 0x7FFFu + lsb) >> 16);
}

int nonfinite(const Word& w, int fmt) {
  int count = 0;
  if (fmt == kFp32) {
    for (int k = 0; k < 8; k++) count += ((w[k] >> 23) & 0xFF) == 0xFF;
  } else {
    for (int k = 0; k < 16; k++) count += ((w[k / 2] >> (16 * (k % 2) + 7)) & 0xFF) == 0xFF;
  }
  return count;
}

uint16_t lane16(const Word& w, int k) { return uint16_t(w[k / 2] >> (16 * (k % 2))); }

std::string hex_word(const Word& w) {
  char buf[80];
  snprintf(buf, sizeof buf, "%08x_%08x_..._%08x", w[7], w[6], w[0]);
  return buf;
}

class Testbench {
 public:
  Testbench(VerilatedContext* context, uint64_t seed)
      : context_(context), top_(new Vqn_dma{context}), rng_(seed) {
    port_ = QN_AXI_BIND(top_.get());
    mem_ = std::make_unique<QnAxiMem>(port_, seed * 7919 + 1);
    idle_inputs();
  }
  ~Testbench() { top_->final(); }

  int failures = 0;

  void reset() {
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    rst_n_ = false;
    top_->rst_n = 0;
    top_->eval();
    mem_->reset();
    for (int i = 0; i < 8; i++) tick();
    rst_n_ = true;
    top_->rst_n = 1;
    for (int i = 0; i < 4; i++) tick();
    for (auto& w : spad_) w = random_word();

    // failures around the reset count before any phase starts
    if (phase_failures_) printf("FAIL reset: %d failure(s)\n", phase_failures_);
    failures += phase_failures_;
    phase_failures_ = 0;
  }

  // phases
  void phase_basic();
  void phase_strided();
  void phase_cvt_values();
  void phase_outstanding_reads();
  void phase_backpressure();
  void phase_outstanding_writes();
  void phase_errors();
  void phase_interlock();
  void phase_records();
  void phase_fetch();
  void phase_fetch_stop(bool ar_blocked);
  void phase_fetch_busy();
  void phase_soak(int count);

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vqn_dma> top_;
  QnAxiPort port_;
  std::unique_ptr<QnAxiMem> mem_;
  std::mt19937_64 rng_;
  bool rst_n_ = false;
  uint64_t cycle_ = 0;
  uint64_t phase_start_ = 0;
  uint64_t phase_limit_ = 0;
  std::string phase_name_;
  int phase_failures_ = 0;
  bool step_timed_out_ = false;

  // scratchpad model
  Word spad_[kSpadWords];
  std::vector<bool> spad_written_ = std::vector<bool>(kSpadWords, false);
  std::deque<std::pair<uint64_t, Word>> read_returns_;
  int wr_grant_pct_ = 70;
  int rd_grant_pct_ = 70;

  // reference state of the phase
  Word ref_spad_[kSpadWords];
  std::vector<bool> ref_spad_known_ = std::vector<bool>(kSpadWords, true);
  std::vector<bool> spad_dest_ = std::vector<bool>(kSpadWords, false);
  std::unordered_map<uint64_t, Word> ref_mem_;
  std::unordered_map<uint64_t, bool> ref_mem_known_;
  std::set<uint64_t> mem_dest_;
  struct Alternative {
    int addr;
    Word before;
    Word after;
    bool before_known;
    bool after_known;
    bool only_before;
  };
  std::unordered_map<int, Alternative> alternatives_;
  std::vector<ErrorRange> errors_;
  uint64_t scr_words_min_ = 0, scr_words_max_ = 0;
  uint64_t scr_nonfinite_min_ = 0, scr_nonfinite_max_ = 0;

  // command driver
  std::vector<Cmd> program_;
  size_t next_cmd_ = 0;
  bool cmd_valid_ = false;
  int cmd_gap_pct_ = 30;
  int tag_counter_ = 0;
  std::deque<Cmd*> loads_open_;
  std::deque<Cmd*> stores_open_;
  std::vector<Cmd*> open_;

  // fetch and record drivers
  std::deque<Fetch> fetch_todo_;
  bool fetch_valid_ = false;
  struct FetchBeat {
    Word data;
    int resp;
    bool last;
  };
  std::deque<FetchBeat> fetch_expect_;

  // Fetching level, and the ring fetches seen on AR. The DMA forms it from ENABLE and the run
  // term of the command unit, and stop_run_ picks which of the two falls when it is off.
  bool fetch_on_ = true;
  bool stop_run_ = false;
  bool stop_after_take_ = false;
  bool ar_held_ = false;
  std::deque<Fetch> fetch_taken_;
  int fetch_withdrawn_ = 0;
  std::vector<Fetch> ring_ars_;

  // Busy ring reads: up from ARVALID through the cycle their last beat is handed on.
  // stop_after_issue_ turns fetching off at the edge where the taken request goes onto AR.
  bool ring_open_ = false;
  bool stop_after_issue_ = false;
  bool stop_next_ = false;
  uint64_t busy_cycles_ = 0;
  int rises_stopped_ = 0;
  std::deque<Record> rec_todo_;
  bool rec_valid_ = false;
  std::deque<Record> rec_open_;

  // observations
  bool scr_expected_ = false;
  bool scr_expect_word_ = false;
  int scr_expect_count_ = 0;
  uint64_t scr_words_ = 0, scr_nonfinite_ = 0;
  bool saw_overlap_ = false;
  struct HullCount {
    uint64_t lo, hi;
    bool write;
    uint64_t bursts;
    size_t index;
  };
  std::vector<HullCount> hull_counts_;

  // random helpers
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }
  bool chance(int pct) { return int(below(100)) < pct; }
  Word random_word() {
    Word w;
    for (auto& x : w) x = uint32_t(rng_());
    return w;
  }

  void fail(const std::string& what) {
    if (phase_failures_ < 12)
      printf("  FAIL [%s @%llu] %s\n", phase_name_.c_str(), (unsigned long long)cycle_,
             what.c_str());
    phase_failures_++;
  }

  void idle_inputs() {
    top_->cmd_dma_valid = 0;
    top_->cmd_dma_fetch_valid = 0;
    top_->regs_dma_enable = 1;
    top_->cmd_dma_fetch_run = 1;
    top_->upd_dma_rec_valid = 0;
    top_->spad_dma_rd_gnt = 0;
    top_->spad_dma_rd_valid = 0;
    top_->spad_dma_wr_gnt = 0;
  }

  // memory backdoor in units
  Word mem_word(uint64_t unit) {
    Word w;
    mem_->read(unit * kUnitBytes, w.data(), kUnitBytes);
    return w;
  }

  int unit_error(uint64_t unit, bool read) const {
    for (const auto& e : errors_)
      if ((read ? e.reads : e.writes) && unit >= e.lo && unit < e.hi) return e.resp;
    return kOkay;
  }

  void add_error(uint64_t unit, uint64_t units, int resp, bool reads, bool writes) {
    errors_.push_back({unit, unit + units, resp, reads, writes});
    mem_->add_error(unit * kUnitBytes, units * kUnitBytes, uint8_t(resp), reads, writes);
  }

  void clear_errors() {
    errors_.clear();
    mem_->clear_errors();
  }

  // reference
  Word ref_mem(uint64_t unit) {
    auto it = ref_mem_.find(unit);
    if (it != ref_mem_.end()) return it->second;
    Word w = mem_word(unit);
    ref_mem_[unit] = w;
    ref_mem_known_[unit] = true;
    return w;
  }

  void reference(Cmd& c) {
    c.spad_out.clear();
    c.mem_out.clear();
    c.err = kOkay;
    c.err_other = kOkay;
    c.bursts = 0;

    // element walk
    struct Element {
      int spad;
      uint64_t unit;
    };
    std::vector<Element> elements;
    for (int p = 0; p <= c.len2; p++)
      for (int r = 0; r <= c.len1; r++) {
        uint64_t row = c.mem + uint64_t(p) * c.mstr2 + uint64_t(r) * c.mstr1;
        for (int w = 0; w <= c.len0; w++) {
          int sa = (c.spad + p * c.sstr2 + r * c.sstr1 + w) % kSpadWords;
          elements.push_back({sa, row + uint64_t(w) * (c.cvt() ? 2 : 1)});
        }
        // bursts: split at 8 beats and 4 KiB
        uint64_t left = uint64_t(c.row_beats());
        uint64_t at = row;
        while (left) {
          uint64_t n = std::min<uint64_t>({left, 8, kPageUnits - at % kPageUnits});
          c.bursts++;
          left -= n;
          at += n;
        }
      }

    // error code of the command
    for (const auto& e : elements) {
      int units = c.cvt() ? 2 : 1;
      for (int k = 0; k < units; k++) {
        // with both codes in one command, whichever beat fails first decides
        int resp = unit_error(e.unit + k, c.load());
        if (resp && !c.err) c.err = resp;
        if (resp && resp != c.err) c.err_other = resp;
      }
    }

    for (const auto& e : elements) {
      if (c.load()) {
        Word value;
        if (c.cvt()) {
          Word lo = ref_mem(e.unit), hi = ref_mem(e.unit + 1);
          for (int k = 0; k < 8; k++) {
            uint32_t a = f32_to_bf16(k < 4 ? lo[2 * k] : hi[2 * k - 8]);
            uint32_t b = f32_to_bf16(k < 4 ? lo[2 * k + 1] : hi[2 * k - 7]);
            value[k] = a | (b << 16);
          }
        } else {
          value = ref_mem(e.unit);
        }
        spad_dest_[e.spad] = true;
        alternatives_.erase(e.spad);
        int fmt = c.cvt() ? kBf16 : c.fmt;
        int lanes = fmt == kFp32 ? 8 : 16;
        bool src_known = ref_mem_known_[e.unit] && (!c.cvt() || ref_mem_known_[e.unit + 1]);
        if (c.err == kOkay && src_known) {
          ref_spad_[e.spad] = value;
          ref_spad_known_[e.spad] = true;
          c.spad_out.push_back({e.spad, value});
          if (c.fmt != kRaw) {
            scr_words_min_++;
            scr_words_max_++;
            scr_nonfinite_min_ += nonfinite(value, fmt);
            scr_nonfinite_max_ += nonfinite(value, fmt);
          }
        } else if (c.err == kOkay) {
          // the source was written from unknown scratchpad words earlier in the phase
          ref_spad_known_[e.spad] = false;
          if (c.fmt != kRaw) {
            scr_words_min_++;
            scr_words_max_++;
            scr_nonfinite_max_ += uint64_t(lanes);
          }
        } else {
          bool bad = unit_error(e.unit, true) || (c.cvt() && unit_error(e.unit + 1, true));
          alternatives_[e.spad] = {e.spad, ref_spad_[e.spad], value,
                                   bool(ref_spad_known_[e.spad]), src_known, bad};
          ref_spad_known_[e.spad] = false;
          if (c.fmt != kRaw) {
            scr_words_max_++;
            scr_nonfinite_max_ += src_known ? uint64_t(nonfinite(value, fmt)) : uint64_t(lanes);
          }
        }
      } else {
        Word src = ref_spad_[e.spad];
        bool known = ref_spad_known_[e.spad];
        std::vector<std::pair<uint64_t, Word>> out;
        if (c.cvt()) {
          Word lo, hi;
          // widening gives the canonical NaN for a BF16 NaN
          auto widen = [](uint16_t h) -> uint32_t {
            bool nan = (h & 0x7F80u) == 0x7F80u && (h & 0x007Fu) != 0;
            return nan ? 0x7FC00000u : uint32_t(h) << 16;
          };
          for (int k = 0; k < 8; k++) {
            lo[k] = widen(lane16(src, k));
            hi[k] = widen(lane16(src, k + 8));
          }
          out.push_back({e.unit, lo});
          out.push_back({e.unit + 1, hi});
        } else {
          out.push_back({e.unit, src});
        }
        for (auto& o : out) {
          mem_dest_.insert(o.first);
          ref_mem(o.first);
          if (c.err == kOkay && known) {
            ref_mem_[o.first] = o.second;
            ref_mem_known_[o.first] = true;
            c.mem_out.push_back(o);
          } else {
            ref_mem_known_[o.first] = false;
          }
        }
      }
    }
  }

  // driver scoreboard, standing in for the command processor
  static bool spad_conflict(const Cmd& a, const Cmd& b) {
    if (!a.load() && !b.load()) return false;
    return a.spad <= b.spad_last() && b.spad <= a.spad_last();
  }

  bool can_dispatch(const Cmd& c) const {
    for (const Cmd* o : open_)
      if (spad_conflict(c, *o)) return false;
    return true;
  }

  void close(Cmd* c) {
    for (size_t i = 0; i < open_.size(); i++)
      if (open_[i] == c) {
        open_.erase(open_.begin() + long(i));
        return;
      }
  }

  const Cmd* load_covering(int addr) const {
    for (const Cmd* c : loads_open_)
      if (addr >= c->spad && addr <= c->spad_last()) return c;
    return nullptr;
  }

  std::string describe(const Cmd& c) const {
    char buf[200];
    snprintf(buf, sizeof buf,
             "cmd %d op %d fmt %d len %d/%d/%d spad %d sstr %d/%d mem 0x%llx mstr %u/%u",
             int(&c - program_.data()), c.op, c.fmt, c.len0, c.len1, c.len2, c.spad, c.sstr1,
             c.sstr2, (unsigned long long)c.mem, c.mstr1, c.mstr2);
    return buf;
  }

  static void encode(const Cmd& c, uint32_t out[4]) {
    unsigned __int128 v = 0;
    auto put = [&v](int lsb, int width, uint64_t value) {
      v |= (unsigned __int128)(value & ((1ull << width) - 1)) << lsb;
    };
    put(0, 8, uint64_t(c.op));
    put(8, 2, uint64_t(c.fmt));
    put(10, 6, uint64_t(c.len0));
    put(16, 13, uint64_t(c.spad));
    put(32, 35, c.mem);
    put(67, 6, uint64_t(c.len1));
    put(73, 6, uint64_t(c.len2));
    put(79, 16, c.mstr1);
    put(95, 16, c.mstr2);
    put(111, 8, uint64_t(c.sstr1));
    put(119, 9, uint64_t(c.sstr2));
    for (int i = 0; i < 4; i++) out[i] = uint32_t(v >> (32 * i));
  }

  // one clock
  void tick() {
    top_->clk = 0;
    top_->eval();
    mem_->sample(rst_n_);

    // handshakes of this cycle
    bool wr_grant = top_->dma_spad_wr_req && top_->spad_dma_wr_gnt;
    int wr_addr = top_->dma_spad_wr_addr;
    Word wr_data;
    for (int i = 0; i < 8; i++) wr_data[i] = top_->dma_spad_wr_data[i];
    bool rd_grant = top_->dma_spad_rd_req && top_->spad_dma_rd_gnt;
    int rd_addr = top_->dma_spad_rd_addr;
    bool cmd_take = top_->cmd_dma_valid && top_->dma_cmd_ready;
    bool fetch_take = top_->cmd_dma_fetch_valid && top_->dma_cmd_fetch_ready &&
                      top_->regs_dma_enable && top_->cmd_dma_fetch_run;
    bool fetch_withdraw = top_->dma_cmd_fetch_withdraw;
    bool ring_ar = top_->axi_arvalid && top_->axi_arid == 32;
    bool ring_rise = ring_ar && !ar_held_;
    bool fetching = top_->regs_dma_enable && top_->cmd_dma_fetch_run;
    bool fetch_busy = top_->dma_regs_fetch_busy;
    Fetch ring_ar_fetch{top_->axi_araddr, int(top_->axi_arlen) + 1};
    ar_held_ = top_->axi_arvalid && !top_->axi_arready;
    bool fetch_beat = top_->dma_cmd_fetch_valid;
    Word fetch_data;
    for (int i = 0; i < 8; i++) fetch_data[i] = top_->dma_cmd_fetch_data[i];
    int fetch_resp = top_->dma_cmd_fetch_resp;
    bool fetch_last = top_->dma_cmd_fetch_last;
    bool rec_take = top_->upd_dma_rec_valid && top_->dma_upd_rec_ready;
    bool rec_done = top_->dma_upd_rec_done;
    int rec_err = top_->dma_upd_rec_err;
    bool rd_done = top_->dma_cmd_rd_done;
    int rd_tag = top_->dma_cmd_rd_tag, rd_err = top_->dma_cmd_rd_err;
    bool wr_done = top_->dma_cmd_wr_done;
    int wr_tag = top_->dma_cmd_wr_tag, wr_err = top_->dma_cmd_wr_err;
    bool scr_word = top_->dma_upd_scr_word;
    int scr_count = top_->dma_upd_scr_nonfinite;
    bool ar_fire = top_->axi_arvalid && top_->axi_arready;
    uint64_t ar_unit = top_->axi_araddr / kUnitBytes;
    int ar_id = top_->axi_arid;
    bool aw_fire = top_->axi_awvalid && top_->axi_awready;
    uint64_t aw_unit = top_->axi_awaddr / kUnitBytes;
    if (mem_->stats.outstanding_reads > 0 && mem_->stats.outstanding_writes > 0)
      saw_overlap_ = true;

    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    mem_->drive(rst_n_);
    context_->timeInc(1);
    cycle_++;

    if (context_->gotError()) {
      fail("assertion failed");
      context_->gotError(false);
    }
    if (!rst_n_) {
      ar_held_ = false;
      ring_open_ = false;
      return;
    }

    // screening pulse of the word granted last cycle
    if (scr_expected_) {
      if (scr_word != scr_expect_word_ || (scr_word && scr_count != scr_expect_count_))
        fail("screening pulse " + std::to_string(scr_word) + "/" + std::to_string(scr_count) +
             ", expected " + std::to_string(scr_expect_word_) + "/" +
             std::to_string(scr_expect_count_));
    } else if (scr_word) {
      fail("screening pulse without a granted load word");
    }
    scr_expected_ = false;
    if (scr_word) {
      scr_words_++;
      scr_nonfinite_ += uint64_t(scr_count);
    }

    // scratchpad write port
    if (wr_grant) {
      const Cmd* owner = load_covering(wr_addr);
      if (!owner || !spad_dest_[wr_addr]) {
        fail("scratchpad write to " + std::to_string(wr_addr) + " outside every open load");
      } else {
        int fmt = owner->cvt() ? kBf16 : owner->fmt;
        scr_expected_ = true;
        scr_expect_word_ = owner->fmt != kRaw;
        scr_expect_count_ = nonfinite(wr_data, fmt);
      }
      spad_[wr_addr] = wr_data;
      spad_written_[wr_addr] = true;
    }

    // scratchpad read port
    if (rd_grant) read_returns_.push_back({cycle_ - 1 + kSpadReadLatency, spad_[rd_addr]});

    // address counts for the stop-on-error checks
    if (ar_fire && ar_id < 32)
      for (auto& h : hull_counts_)
        if (!h.write && ar_unit >= h.lo && ar_unit <= h.hi) h.bursts++;
    if (aw_fire)
      for (auto& h : hull_counts_)
        if (h.write && aw_unit >= h.lo && aw_unit <= h.hi) h.bursts++;

    // commands
    if (cmd_take) {
      Cmd* c = &program_[next_cmd_++];
      open_.push_back(c);
      (c->load() ? loads_open_ : stores_open_).push_back(c);
      cmd_valid_ = false;
    }
    if (rd_done) {
      if (loads_open_.empty()) {
        fail("load completion with no open load");
      } else {
        Cmd* c = loads_open_.front();
        loads_open_.pop_front();
        if (rd_tag != c->tag || (rd_err != c->err && (!c->err_other || rd_err != c->err_other)))
          fail("load completion tag " + std::to_string(rd_tag) + " err " +
               std::to_string(rd_err) + ", expected tag " + std::to_string(c->tag) + " err " +
               std::to_string(c->err));
        int bad = 0;
        if (rd_err != c->err) c->spad_out.clear();
        for (auto& o : c->spad_out)
          if (spad_[o.first] != o.second && bad++ < 3)
            fail("load done but word " + std::to_string(o.first) + " is " +
                 hex_word(spad_[o.first]) + ", expected " + hex_word(o.second) + " (" +
                 describe(*c) + ")");
        close(c);
      }
    }
    if (wr_done) {
      if (stores_open_.empty()) {
        fail("store completion with no open store");
      } else {
        Cmd* c = stores_open_.front();
        stores_open_.pop_front();
        if (wr_tag != c->tag || (wr_err != c->err && (!c->err_other || wr_err != c->err_other)))
          fail("store completion tag " + std::to_string(wr_tag) + " err " +
               std::to_string(wr_err) + ", expected tag " + std::to_string(c->tag) + " err " +
               std::to_string(c->err));
        int bad = 0;
        for (auto& o : c->mem_out)
          if (mem_word(o.first) != o.second && bad++ < 3)
            fail("store done but unit " + std::to_string(o.first) + " is " +
                 hex_word(mem_word(o.first)) + ", expected " + hex_word(o.second) + " (" +
                 describe(*c) + ")");
        close(c);
      }
    }

    // ring fetch
    if (stop_next_) {
      fetch_on_ = false;
      stop_next_ = false;
    }
    bool busy_expected = ring_ar || ring_open_;
    if (fetch_busy != busy_expected)
      fail("ring read busy flag " + std::to_string(fetch_busy) + ", expected " +
           std::to_string(busy_expected));
    if (ring_ar && ar_fire) ring_open_ = true;
    if (fetch_beat && fetch_last) ring_open_ = false;
    if (fetch_busy) busy_cycles_++;
    if (ring_rise && !fetching) rises_stopped_++;
    if (ring_rise) ring_ars_.push_back(ring_ar_fetch);
    if (fetch_withdraw) {
      // the withdrawn request is the newest taken one, and none of its beats may have come
      fetch_withdrawn_++;
      if (fetch_taken_.empty() || fetch_expect_.size() < size_t(fetch_taken_.back().beats)) {
        fail("ring fetch withdrawn with no waiting request");
      } else {
        for (int b = 0; b < fetch_taken_.back().beats; b++) fetch_expect_.pop_back();
        fetch_taken_.pop_back();
      }
    }
    if (fetch_take) {
      Fetch f = fetch_todo_.front();
      fetch_todo_.pop_front();
      fetch_valid_ = false;
      fetch_taken_.push_back(f);
      if (fetch_taken_.size() > 1) fetch_taken_.pop_front();
      for (int b = 0; b < f.beats; b++) {
        uint64_t unit = f.addr / kUnitBytes + uint64_t(b);
        fetch_expect_.push_back({mem_word(unit), unit_error(unit, true), b == f.beats - 1});
      }
      if (stop_after_take_) {
        fetch_on_ = false;
        stop_after_take_ = false;
      }
      if (stop_after_issue_) {
        stop_next_ = true;
        stop_after_issue_ = false;
      }
    }
    if (fetch_beat) {
      if (fetch_expect_.empty()) {
        fail("unexpected fetch beat");
      } else {
        FetchBeat e = fetch_expect_.front();
        fetch_expect_.pop_front();
        if (fetch_resp != e.resp || fetch_last != e.last ||
            (e.resp == kOkay && fetch_data != e.data))
          fail("fetch beat resp " + std::to_string(fetch_resp) + " last " +
               std::to_string(fetch_last) + " data " + hex_word(fetch_data) + ", expected " +
               std::to_string(e.resp) + " " + std::to_string(e.last) + " " + hex_word(e.data));
      }
    }

    // health record
    if (rec_take) {
      rec_open_.push_back(rec_todo_.front());
      rec_todo_.pop_front();
      rec_valid_ = false;
    }
    if (rec_done) {
      if (rec_open_.empty()) {
        fail("record completion with nothing open");
      } else {
        Record r = rec_open_.front();
        rec_open_.pop_front();
        if (rec_err != r.err)
          fail("record err " + std::to_string(rec_err) + ", expected " + std::to_string(r.err));
        if (r.err == kOkay && mem_word(r.addr / kUnitBytes) != r.data)
          fail("record data not in memory at done");
      }
    }

    drive_inputs();

    if (mem_->failed()) {
      fail("AXI model: " + mem_->violations().back());
      throw std::runtime_error("AXI protocol violation");
    }
  }

  void drive_inputs() {
    // scratchpad grants and read data
    top_->spad_dma_wr_gnt = top_->dma_spad_wr_req && chance(wr_grant_pct_);
    top_->spad_dma_rd_gnt = top_->dma_spad_rd_req && chance(rd_grant_pct_);
    top_->spad_dma_rd_valid = 0;
    if (!read_returns_.empty() && read_returns_.front().first == cycle_) {
      top_->spad_dma_rd_valid = 1;
      for (int i = 0; i < 8; i++) top_->spad_dma_rd_data[i] = read_returns_.front().second[i];
      read_returns_.pop_front();
    } else {
      for (int i = 0; i < 8; i++) top_->spad_dma_rd_data[i] = uint32_t(rng_());
    }
    if (!read_returns_.empty() && read_returns_.front().first < cycle_)
      fail("scratchpad model: missed read return");

    // command driver
    uint32_t words[4];
    if (!cmd_valid_ && next_cmd_ < program_.size() && !chance(cmd_gap_pct_) &&
        can_dispatch(program_[next_cmd_]))
      cmd_valid_ = true;
    if (cmd_valid_) {
      encode(program_[next_cmd_], words);
      top_->cmd_dma_tag = uint8_t(program_[next_cmd_].tag);
    } else {
      for (auto& w : words) w = uint32_t(rng_());
      top_->cmd_dma_tag = uint8_t(below(kTagCount));
    }
    top_->cmd_dma_valid = cmd_valid_;
    for (int i = 0; i < 4; i++) top_->cmd_dma_cmd[i] = words[i];

    // fetch driver: the command unit offers its request whether fetching is on or not
    if (!fetch_valid_ && !fetch_todo_.empty() && chance(50)) fetch_valid_ = true;
    top_->regs_dma_enable = fetch_on_ || stop_run_;
    top_->cmd_dma_fetch_run = fetch_on_ || !stop_run_;
    top_->cmd_dma_fetch_valid = fetch_valid_;
    if (fetch_valid_) {
      top_->cmd_dma_fetch_addr = fetch_todo_.front().addr;
      top_->cmd_dma_fetch_beats = uint8_t(fetch_todo_.front().beats);
    }

    // record driver
    if (!rec_valid_ && !rec_todo_.empty() && chance(20)) rec_valid_ = true;
    top_->upd_dma_rec_valid = rec_valid_;
    if (rec_valid_) {
      top_->upd_dma_rec_addr = rec_todo_.front().addr;
      for (int i = 0; i < 8; i++) top_->upd_dma_rec_data[i] = rec_todo_.front().data[i];
    }
  }

  // phase control
  void begin(const std::string& name, uint64_t limit) {
    phase_name_ = name;
    phase_failures_ = 0;
    phase_start_ = cycle_;
    phase_limit_ = limit;
    step_timed_out_ = false;
    for (int i = 0; i < kSpadWords; i++) {
      ref_spad_[i] = spad_[i];
      ref_spad_known_[i] = true;
      spad_dest_[i] = false;
      spad_written_[i] = false;
    }
    ref_mem_.clear();
    ref_mem_known_.clear();
    mem_dest_.clear();
    alternatives_.clear();
    mem_->clear_dut_written();
    program_.clear();
    next_cmd_ = 0;
    scr_words_min_ = scr_words_max_ = scr_nonfinite_min_ = scr_nonfinite_max_ = 0;
    scr_words_ = scr_nonfinite_ = 0;
    saw_overlap_ = false;
    hull_counts_.clear();
  }

  void add(Cmd c) {
    c.tag = tag_counter_++ % kTagCount;
    program_.push_back(c);
  }

  void add_record(uint64_t addr, const Word& data) {
    int err = unit_error(addr / kUnitBytes, false);
    rec_todo_.push_back({addr, data, err});
    if (err == kOkay) {
      ref_mem_[addr / kUnitBytes] = data;
      ref_mem_known_[addr / kUnitBytes] = true;
    } else {
      ref_mem(addr / kUnitBytes);
      ref_mem_known_[addr / kUnitBytes] = false;
    }
    mem_dest_.insert(addr / kUnitBytes);
  }

  void watch_hull(const Cmd& c) {
    hull_counts_.push_back({c.mem, c.mem_last(), !c.load(), 0, program_.size() - 1});
  }

  bool drained() const {
    return next_cmd_ == program_.size() && open_.empty() && fetch_todo_.empty() &&
           fetch_expect_.empty() && rec_todo_.empty() && rec_open_.empty() &&
           top_->dma_idle && mem_->idle() && read_returns_.empty();
  }

  // Ticks until done or for at most `cycles`. The first step of a phase that times out fails it,
  // and every later step of that phase returns at once.
  void tick_until(const std::function<bool()>& done, uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !done() && !step_timed_out_; i++) tick();
    if (!done() && !step_timed_out_) {
      fail("watchdog: directed step did not finish");
      step_timed_out_ = true;
    }
  }

  // Runs the reference over the whole program first, then the DUT, then compares.
  bool run() {
    for (auto& c : program_) reference(c);
    while (!drained()) {
      tick();
      if (cycle_ - phase_start_ > phase_limit_) {
        fail("watchdog: phase did not drain within " + std::to_string(phase_limit_) +
             " cycles (" + std::to_string(next_cmd_) + "/" + std::to_string(program_.size()) +
             " commands taken, " + std::to_string(open_.size()) + " open)");
        break;
      }
    }
    for (int i = 0; i < 8; i++) tick();
    compare();
    return phase_failures_ == 0;
  }

  void compare() {
    // scratchpad
    int bad = 0;
    for (int i = 0; i < kSpadWords; i++) {
      if (ref_spad_known_[i] && spad_[i] != ref_spad_[i] && bad++ < 4)
        fail("scratchpad word " + std::to_string(i) + " is " + hex_word(spad_[i]) +
             ", expected " + hex_word(ref_spad_[i]));
      if (spad_written_[i] && !spad_dest_[i] && bad++ < 4)
        fail("scratchpad word " + std::to_string(i) + " written by no load");
    }
    for (const auto& entry : alternatives_) {
      const Alternative& a = entry.second;
      const Word& now = spad_[a.addr];
      if (a.only_before ? (a.before_known && now != a.before)
                        : (a.before_known && a.after_known && now != a.before && now != a.after)) {
        if (bad++ < 4)
          fail(std::string("failed load word ") + std::to_string(a.addr) +
               (a.only_before ? " from an error beat was written" : " holds neither value"));
      }
    }

    // memory
    for (const auto& m : ref_mem_) {
      if (!ref_mem_known_[m.first]) continue;
      if (mem_word(m.first) != m.second && bad++ < 4)
        fail("memory unit " + std::to_string(m.first) + " is " + hex_word(mem_word(m.first)) +
             ", expected " + hex_word(m.second));
    }
    std::set<uint64_t> stray;
    mem_->for_each_dut_written([&](uint64_t addr) {
      if (!mem_dest_.count(addr / kUnitBytes)) stray.insert(addr / kUnitBytes);
    });
    if (!stray.empty()) fail(std::to_string(stray.size()) + " memory units written by no store");

    // screening totals
    if (scr_words_ < scr_words_min_ || scr_words_ > scr_words_max_ ||
        scr_nonfinite_ < scr_nonfinite_min_ || scr_nonfinite_ > scr_nonfinite_max_)
      fail("screening totals " + std::to_string(scr_words_) + " words, " +
           std::to_string(scr_nonfinite_) + " non-finite; expected " +
           std::to_string(scr_words_min_) + ".." + std::to_string(scr_words_max_) + ", " +
           std::to_string(scr_nonfinite_min_) + ".." + std::to_string(scr_nonfinite_max_));
  }

  bool finish() {
    uint64_t loads = 0, stores = 0, words = 0;
    for (auto& c : program_) {
      (c.load() ? loads : stores)++;
      words += uint64_t(c.words());
    }
    printf("%s %-20s %4llu loads %4llu stores %7llu words %8llu cycles, %llu screened\n",
           phase_failures_ ? "FAIL" : "PASS", phase_name_.c_str(), (unsigned long long)loads,
           (unsigned long long)stores, (unsigned long long)words,
           (unsigned long long)(cycle_ - phase_start_), (unsigned long long)scr_words_);
    failures += phase_failures_;
    program_.clear();
    next_cmd_ = 0;
    return phase_failures_ == 0;
  }

  // command shapes
  Cmd shape(int op, int max_words, bool allow_3d) {
    Cmd c;
    c.op = op;
    c.fmt = (op == kLoadCvt) ? kBf16 : int(below(3));
    for (;;) {
      c.len0 = int(below(chance(30) ? 64 : 12));
      c.len1 = int(below(chance(50) ? 1 : 16));
      c.len2 = allow_3d && chance(50) ? int(below(4)) : 0;
      if (c.words() > max_words) continue;
      c.sstr1 = c.len0 + 1 + int(below(4));
      c.sstr2 = c.len2 ? (c.len1 + 1) * c.sstr1 + int(below(4)) : int(below(16));
      if (c.sstr1 > 255 || c.sstr2 > 511) continue;
      break;
    }
    int beats = c.row_beats();
    bool overlap_rows = c.load() && chance(15);
    c.mstr1 = overlap_rows ? uint32_t(below(uint64_t(beats))) : uint32_t(beats + below(150));
    c.mstr2 = c.len2 ? uint32_t((c.len1 + 1) * c.mstr1 + below(300)) : uint32_t(below(64));
    if (c.cvt()) {
      c.mstr1 &= ~1u;
      c.mstr2 &= ~1u;
    }
    return c;
  }

  // Places the memory side, often so that a row starts a few beats before a 4 KiB edge.
  void place_mem(Cmd& c, uint64_t base) {
    uint64_t unit = base + below(64) * kPageUnits;
    if (chance(60)) unit += kPageUnits - 1 - below(12);
    else unit += below(kPageUnits);
    if (c.cvt()) unit &= ~1ull;
    c.mem = unit;
  }

  void place_spad(Cmd& c, int lo, int hi) {
    int span = c.spad_last() - c.spad + 1;
    c.spad = lo + int(below(uint64_t(std::max(1, hi - lo - span))));
  }

  // a store window of its own, so stores never overlap each other in memory
  uint64_t store_cursor_ = kStoreArea;
  void place_store(Cmd& c) {
    uint64_t span = c.mem_last() - c.mem + 1;
    uint64_t unit = store_cursor_ + kPageUnits - 1 - below(8);
    if (c.cvt()) unit &= ~1ull;
    c.mem = unit;
    store_cursor_ = (unit + span + 2 * kPageUnits) & ~(kPageUnits - 1);
  }

 public:
  void set_traffic(int stall, int wr_grant, int rd_grant, int cmd_gap) {
    mem_->config.ar_stall = stall;
    mem_->config.r_gap = stall;
    mem_->config.aw_stall = stall;
    mem_->config.w_stall = stall;
    mem_->config.b_gap = stall;
    wr_grant_pct_ = wr_grant;
    rd_grant_pct_ = rd_grant;
    cmd_gap_pct_ = cmd_gap;
  }

};

// Basic one-row commands of every kind
void Testbench::phase_basic() {
  begin("basic", 20000);
  Cmd ld;
  ld.op = kLoad;
  ld.fmt = kBf16;
  ld.len0 = 7;
  ld.sstr1 = 8;
  ld.mstr1 = 8;
  ld.mem = kLoadArea + 5;
  ld.spad = 100;
  add(ld);
  Cmd st;
  st.op = kStore;
  st.len0 = 3;
  st.sstr1 = 4;
  st.mstr1 = 4;
  st.spad = 500;
  st.mem = kStoreArea + 1;
  add(st);
  Cmd lc;
  lc.op = kLoadCvt;
  lc.fmt = kBf16;
  lc.len0 = 4;
  lc.sstr1 = 5;
  lc.mstr1 = 10;
  lc.mem = kLoadArea + 300;
  lc.spad = 200;
  add(lc);
  Cmd sc;
  sc.op = kStoreCvt;
  sc.len0 = 2;
  sc.sstr1 = 3;
  sc.mstr1 = 6;
  sc.spad = 600;
  sc.mem = kStoreArea + 1000;
  add(sc);
  run();
  finish();
}

// Random 2-D and 3-D transfers with and without conversion, many crossing 4 KiB edges
void Testbench::phase_strided() {
  begin("strided", 400000);
  for (int i = 0; i < 40; i++) {
    int op = 1 + int(below(4));
    Cmd c = shape(op, 600, true);
    if (c.load()) {
      place_mem(c, kLoadArea + 0x10000 * uint64_t(below(4)));
      place_spad(c, 0, 4096);
    } else {
      place_store(c);
      place_spad(c, 4096, kSpadWords);
    }
    add(c);
  }
  // one load and one store that end on the last unit of the address space
  Cmd top_load;
  top_load.op = kLoad;
  top_load.fmt = kRaw;
  top_load.len0 = 9;
  top_load.len1 = 1;
  top_load.sstr1 = 10;
  top_load.mstr1 = 10;
  top_load.mem = kTopUnit - 19;
  top_load.spad = 5000;
  add(top_load);
  run();
  finish();
}

// FP32 rounding ties, NaN, infinity, overflow and subnormals through LOAD_CVT, and BF16 special
// values through STORE_CVT
void Testbench::phase_cvt_values() {
  static const uint32_t specials[] = {
      0x3F808000u, 0x3F818000u, 0xBF808000u, 0x3F80C000u, 0x3F807FFFu, 0x3F808001u,
      0x7F7FFFFFu, 0x7F7F8000u, 0x7F7F7FFFu, 0xFF7FFFFFu, 0x7F800000u, 0xFF800000u,
      0x7FC00000u, 0x7F800001u, 0xFFFFFFFFu, 0x7FBFFFFFu, 0x00000000u, 0x80000000u,
      0x00008000u, 0x00018000u, 0x007FFFFFu, 0x807F8000u, 0x00000001u, 0x3F800000u};
  const uint64_t base = kLoadArea + 0x80000;
  for (uint64_t u = 0; u < 512; u++) {
    Word w;
    for (int k = 0; k < 8; k++)
      w[k] = chance(70) ? specials[below(sizeof specials / 4)] : uint32_t(rng_());
    mem_->write((base + u) * kUnitBytes, w.data(), kUnitBytes);
  }
  static const uint16_t bf_specials[] = {0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFFF, 0x0001,
                                         0x8000, 0x0000, 0x7F7F, 0x3F80};
  for (int a = 6000; a < 6400; a++) {
    Word w;
    for (int k = 0; k < 8; k++) {
      uint32_t lo = chance(70) ? bf_specials[below(10)] : uint32_t(rng_() & 0xFFFF);
      uint32_t hi = chance(70) ? bf_specials[below(10)] : uint32_t(rng_() & 0xFFFF);
      w[k] = lo | (hi << 16);
    }
    spad_[a] = w;
  }
  begin("cvt_values", 200000);
  for (int i = 0; i < 6; i++) {
    Cmd c;
    c.op = kLoadCvt;
    c.fmt = kBf16;
    c.len0 = 15;
    c.len1 = 3;
    c.sstr1 = 16;
    c.mstr1 = 32;
    c.mem = base + uint64_t(i) * 128;
    c.spad = 1000 + i * 64;
    add(c);
  }
  for (int i = 0; i < 4; i++) {
    Cmd c;
    c.op = kLoad;
    c.fmt = (i % 2) ? kFp32 : kBf16;
    c.len0 = 31;
    c.sstr1 = 32;
    c.mstr1 = 32;
    c.mem = base + uint64_t(i) * 64;
    c.spad = 2000 + i * 32;
    add(c);
  }
  for (int i = 0; i < 4; i++) {
    Cmd c;
    c.op = kStoreCvt;
    c.len0 = 24;
    c.len1 = 3;
    c.sstr1 = 25;
    c.mstr1 = 50;
    c.spad = 6000 + i * 100;
    place_store(c);
    add(c);
  }
  run();
  finish();
}

// One large load with no stalls, enough to keep all 32 slots busy
void Testbench::phase_outstanding_reads() {
  set_traffic(0, 100, 100, 0);
  begin("outstanding_reads", 200000);
  mem_->stats = QnAxiMem::Stats();
  Cmd c;
  c.op = kLoad;
  c.fmt = kFp32;
  c.len0 = 63;
  c.len1 = 63;
  c.sstr1 = 64;
  c.mstr1 = 64;
  c.mem = kLoadArea + 0x200000;
  c.spad = 0;
  add(c);
  Cmd d = c;
  d.op = kLoadCvt;
  d.fmt = kBf16;
  d.len1 = 31;
  d.mstr1 = 128;
  d.spad = 4096;
  add(d);
  run();
  printf("     max outstanding reads %d (32 slots)\n", mem_->stats.max_outstanding_reads);
  if (mem_->stats.max_outstanding_reads != 32) {
    fail("read engine never had 32 bursts in flight");
  }
  finish();
  set_traffic(20, 70, 70, 30);
}

// Slow scratchpad grants fill the landing buffer, so RREADY has to drop
void Testbench::phase_backpressure() {
  set_traffic(5, 20, 70, 0);
  begin("backpressure", 400000);
  mem_->stats = QnAxiMem::Stats();
  for (int i = 0; i < 6; i++) {
    Cmd c = shape(i % 2 ? kLoadCvt : kLoad, 1024, true);
    place_mem(c, kLoadArea + 0x300000);
    place_spad(c, i * 1300, i * 1300 + 1300);
    add(c);
  }
  run();
  printf("     R beats held by RREADY %llu\n", (unsigned long long)mem_->stats.r_backpressure);
  if (mem_->stats.r_backpressure == 0) {
    fail("RREADY never dropped");
  }
  finish();
  set_traffic(20, 70, 70, 30);
}

// One large store with no stalls, enough to reach 16 outstanding write bursts
void Testbench::phase_outstanding_writes() {
  set_traffic(0, 100, 100, 0);
  begin("outstanding_writes", 200000);
  mem_->stats = QnAxiMem::Stats();
  Cmd c;
  c.op = kStore;
  c.len0 = 63;
  c.len1 = 63;
  c.sstr1 = 64;
  c.mstr1 = 64;
  c.spad = 0;
  place_store(c);
  add(c);
  Cmd d;
  d.op = kStoreCvt;
  d.len0 = 63;
  d.len1 = 15;
  d.sstr1 = 64;
  d.mstr1 = 128;
  d.spad = 4096;
  place_store(d);
  add(d);
  run();
  printf("     max outstanding writes %d (limit 16)\n", mem_->stats.max_outstanding_writes);
  if (mem_->stats.max_outstanding_writes != 16) {
    fail("write engine never had 16 bursts in flight");
  }
  finish();
  set_traffic(20, 70, 70, 30);
}

// SLVERR and DECERR in the middle of bursts, on loads and stores, each followed by clean commands
void Testbench::phase_errors() {
  begin("errors", 400000);
  const uint64_t lbase = kLoadArea + 0x400000;

  // large loads with one bad unit in their third burst, then a clean load
  int spad = 0;
  for (int i = 0; i < 4; i++) {
    Cmd c;
    c.op = (i < 2) ? kLoad : kLoadCvt;
    c.fmt = (i % 2) ? kFp32 : kBf16;
    if (c.op == kLoadCvt) c.fmt = kBf16;
    c.len0 = 63;
    c.len1 = 15;
    c.sstr1 = 64;
    c.mstr1 = uint32_t(c.row_beats() + 64);
    c.mem = lbase + uint64_t(i) * 0x10000;
    c.spad = spad;
    spad += c.words();
    // beat 20 is in the middle of the third burst, beat 21 is the second half of a CVT pair
    uint64_t bad = c.mem + ((i == 3) ? 21 : 20);
    add_error(bad, 1, (i % 2) ? kDecerr : kSlverr, true, false);
    add(c);
    watch_hull(c);

    Cmd clean = shape(kLoad, 200, true);
    place_mem(clean, lbase + 0x80000 + uint64_t(i) * 0x8000);
    clean.spad = 7000 + i * 200;
    clean.len2 = 0;
    clean.len1 = 0;
    clean.len0 = std::min(clean.len0, 63);
    add(clean);
  }

  // stores with a bad unit in the middle of a burst, then clean stores
  for (int i = 0; i < 3; i++) {
    Cmd c;
    c.op = (i == 2) ? kStoreCvt : kStore;
    c.len0 = 63;
    c.len1 = 15;
    c.sstr1 = 64;
    c.mstr1 = uint32_t(c.row_beats() + 32);
    c.spad = 4096 + i * 1024;
    place_store(c);
    add_error(c.mem + 21, 1, (i % 2) ? kDecerr : kSlverr, false, true);
    add(c);
    watch_hull(c);

    Cmd clean;
    clean.op = kStore;
    clean.len0 = 20;
    clean.len1 = 2;
    clean.sstr1 = 21;
    clean.mstr1 = 30;
    clean.spad = 7700 + i * 65;
    place_store(clean);
    add(clean);
  }

  // an error on the very last beat of a small load
  Cmd tail;
  tail.op = kLoad;
  tail.fmt = kRaw;
  tail.len0 = 5;
  tail.sstr1 = 6;
  tail.mstr1 = 6;
  tail.mem = lbase + 0x70000;
  tail.spad = 7900;
  add_error(tail.mem + 5, 1, kDecerr, true, false);
  add(tail);

  run();

  // An error early in a large command must stop its bursts long before the end.
  for (const auto& h : hull_counts_) {
    const Cmd& c = program_[h.index];
    printf("     %s with error: %llu of %llu bursts issued\n", c.load() ? "load " : "store",
           (unsigned long long)h.bursts, (unsigned long long)c.bursts);
    if (h.bursts * 2 > c.bursts) fail("bursts kept going after the error response");
  }
  finish();
  clear_errors();
}

void Testbench::phase_interlock() {
  begin("interlock", 400000);
  const uint64_t x = kStoreArea + 0x100000;
  const uint64_t y = kLoadArea + 0x500000;

  // store then load of the same memory: the load must see the stored data
  Cmd s1;
  s1.op = kStore;
  s1.len0 = 63;
  s1.len1 = 7;
  s1.sstr1 = 64;
  s1.mstr1 = 64;
  s1.spad = 0;
  s1.mem = x;
  add(s1);
  Cmd l1 = s1;
  l1.op = kLoad;
  l1.fmt = kRaw;
  l1.spad = 1024;
  add(l1);

  // load then store of the same memory: the load must see the old data
  Cmd l2;
  l2.op = kLoadCvt;
  l2.fmt = kBf16;
  l2.len0 = 31;
  l2.len1 = 7;
  l2.sstr1 = 32;
  l2.mstr1 = 64;
  l2.mem = y;
  l2.spad = 2048;
  add(l2);
  Cmd s2;
  s2.op = kStore;
  s2.len0 = 63;
  s2.len1 = 7;
  s2.sstr1 = 64;
  s2.mstr1 = 64;
  s2.spad = 3072;
  s2.mem = y;
  add(s2);

  // hulls that meet in one unit only
  Cmd s3;
  s3.op = kStoreCvt;
  s3.len0 = 9;
  s3.sstr1 = 10;
  s3.mstr1 = 20;
  s3.spad = 4000;
  s3.mem = x + 0x10000;
  add(s3);
  Cmd l3;
  l3.op = kLoad;
  l3.fmt = kFp32;
  l3.len0 = 9;
  l3.sstr1 = 10;
  l3.mstr1 = 10;
  l3.spad = 4100;
  l3.mem = s3.mem_last();
  add(l3);

  // independent load and store that should run side by side
  Cmd l4;
  l4.op = kLoad;
  l4.fmt = kBf16;
  l4.len0 = 63;
  l4.len1 = 15;
  l4.sstr1 = 64;
  l4.mstr1 = 64;
  l4.mem = kLoadArea + 0x600000;
  l4.spad = 5000;
  add(l4);
  Cmd s4;
  s4.op = kStore;
  s4.len0 = 63;
  s4.len1 = 15;
  s4.sstr1 = 64;
  s4.mstr1 = 64;
  s4.spad = 200;
  place_store(s4);
  add(s4);
  run();
  if (!saw_overlap_) fail("loads and stores never overlapped");
  finish();
}

// Health records, one of them into an error range, between stores
void Testbench::phase_records() {
  begin("records", 200000);
  add_error(kRecordArea + 7, 1, kSlverr, false, true);
  for (int i = 0; i < 10; i++) {
    add_record((kRecordArea + uint64_t(i)) * kUnitBytes, random_word());
    if (i % 3 == 0) {
      Cmd c = shape(i % 2 ? kStoreCvt : kStore, 300, false);
      place_store(c);
      place_spad(c, 0, kSpadWords);
      add(c);
    }
  }
  run();
  finish();
  clear_errors();
}

// Ring fetches of 1 to 8 beats next to loads, some with error responses
void Testbench::phase_fetch() {
  begin("fetch", 300000);
  add_error(kRingArea + 40, 1, kSlverr, true, false);
  add_error(kRingArea + 77, 2, kDecerr, true, false);
  for (int i = 0; i < 60; i++) {
    uint64_t block = kRingArea + below(16) * 8;
    int first = int(below(8));
    int beats = 1 + int(below(uint64_t(8 - first)));
    fetch_todo_.push_back({(block + uint64_t(first)) * kUnitBytes, beats});
  }
  for (int i = 0; i < 8; i++) {
    Cmd c = shape(i % 2 ? kLoadCvt : kLoad, 400, true);
    place_mem(c, kLoadArea + 0x700000);
    place_spad(c, 0, kSpadWords);
    add(c);
  }
  run();
  finish();
  clear_errors();
}

// A ring request the DMA has taken but not put on AR when fetching stops. The command unit model
// takes fetching off in the cycle after the DMA takes a request in the old ring and, some cycles
// later, turns it on again with one request in a ring at a new base. With ar_blocked, ARREADY is
// held low behind a load burst, so the old request is still waiting for AR while fetching stops,
// the base moves and fetching starts again, and ARREADY returns only after that. The old request
// must never reach AR and must be withdrawn once, and the new one, offered while fetching is still
// off, must go out once. ENABLE falls in fetch_stop and the run term in fetch_stop_blocked.
void Testbench::phase_fetch_stop(bool ar_blocked) {
  begin(ar_blocked ? "fetch_stop_blocked" : "fetch_stop", 100000);
  const Fetch old_fetch{(kRingArea + 0x100 + 2) * kUnitBytes, 2};
  const Fetch new_fetch{(kRingArea + 0x400) * kUnitBytes, 4};
  mem_->config.ar_stall = ar_blocked ? 100 : 0;
  stop_run_ = ar_blocked;
  if (ar_blocked) {
    Cmd c;
    c.op = kLoad;
    c.fmt = kRaw;
    c.len0 = 15;
    c.sstr1 = 16;
    c.mstr1 = 16;
    c.mem = kLoadArea + 0x900000;
    c.spad = 3000;
    add(c);
  }
  for (auto& c : program_) reference(c);
  ring_ars_.clear();
  fetch_taken_.clear();
  fetch_withdrawn_ = 0;

  auto wait = [&](int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  };

  if (ar_blocked) {
    tick_until([&] { return bool(top_->axi_arvalid); }, 2000);
    fetch_todo_.push_back(old_fetch);
    tick_until([&] { return fetch_todo_.empty(); }, 2000);
    wait(5);
    fetch_on_ = false;
  } else {
    stop_after_take_ = true;
    fetch_todo_.push_back(old_fetch);
    tick_until([&] { return !fetch_on_; }, 2000);
  }
  fetch_todo_.push_back(new_fetch);
  wait(8);
  fetch_on_ = true;
  if (ar_blocked) {
    wait(20);
    mem_->config.ar_stall = 20;
  }
  tick_until([&] { return drained(); }, 20000);
  wait(8);
  compare();

  auto text = [](const Fetch& f) {
    char buf[48];
    snprintf(buf, sizeof buf, " 0x%llx/%d", (unsigned long long)f.addr, f.beats);
    return std::string(buf);
  };
  if (ring_ars_.size() != 1 || ring_ars_[0].addr != new_fetch.addr ||
      ring_ars_[0].beats != new_fetch.beats) {
    std::string seen;
    for (const Fetch& f : ring_ars_) seen += text(f);
    fail("ring ARs" + (seen.empty() ? std::string(" none") : seen) + ", expected only" +
         text(new_fetch));
  }
  if (fetch_withdrawn_ != 1)
    fail(std::to_string(fetch_withdrawn_) + " ring requests withdrawn, expected 1");
  finish();
  mem_->config.ar_stall = 20;
}

// Ring reads against the busy flag, which tick() checks in every phase. A read goes out, one
// waits on AR while ARREADY is low, one goes onto AR at the edge where fetching stops, and one is
// taken and dropped because fetching stops in the next cycle. The dropped request must never
// raise the flag, and the others must raise it with ARVALID and hold it through the cycle their
// last beat is handed on.
void Testbench::phase_fetch_busy() {
  begin("fetch_busy", 20000);
  const int ar_stall = mem_->config.ar_stall;
  const Fetch fetches[4] = {{(kRingArea + 0x500 + 1) * kUnitBytes, 4},
                            {(kRingArea + 0x508) * kUnitBytes, 8},
                            {(kRingArea + 0x510 + 6) * kUnitBytes, 2},
                            {(kRingArea + 0x518) * kUnitBytes, 3}};
  ring_ars_.clear();
  fetch_withdrawn_ = 0;
  busy_cycles_ = 0;
  rises_stopped_ = 0;

  auto returned = [&] { return fetch_todo_.empty() && fetch_expect_.empty(); };

  mem_->config.ar_stall = 0;
  fetch_todo_.push_back(fetches[0]);
  tick_until(returned, 2000);
  uint64_t plain = busy_cycles_;

  mem_->config.ar_stall = 100;
  fetch_todo_.push_back(fetches[1]);
  tick_until([&] { return bool(top_->axi_arvalid); }, 2000);
  for (int i = 0; i < 10; i++) tick();
  mem_->config.ar_stall = 0;
  tick_until(returned, 2000);

  stop_after_issue_ = true;
  fetch_todo_.push_back(fetches[2]);
  tick_until([&] { return !fetch_on_; }, 2000);
  tick_until(returned, 2000);
  fetch_on_ = true;

  stop_after_take_ = true;
  fetch_todo_.push_back(fetches[3]);
  tick_until([&] { return !fetch_on_; }, 2000);
  for (int i = 0; i < 20; i++) tick();
  fetch_on_ = true;
  mem_->config.ar_stall = ar_stall;

  // the steps themselves happened
  if (ring_ars_.size() != 3) fail(std::to_string(ring_ars_.size()) + " ring ARs, expected 3");
  if (fetch_withdrawn_ != 1)
    fail(std::to_string(fetch_withdrawn_) + " ring requests withdrawn, expected 1");
  if (rises_stopped_ != 1)
    fail(std::to_string(rises_stopped_) + " ring ARs raised with fetching off, expected 1");
  if (plain == 0) fail("busy flag never seen for the plain read");
  finish();
}

// Random mix of everything with memory overlaps between loads and stores
void Testbench::phase_soak(int count) {
  begin("soak", 2000000);
  add_error(kLoadArea + 0x800000 + 300, 1, kSlverr, true, false);
  add_error(kLoadArea + 0x800000 + 2000, 1, kDecerr, true, false);
  std::vector<Cmd> stores;
  for (int i = 0; i < count; i++) {
    int op = 1 + int(below(4));
    Cmd c = shape(op, 500, true);
    if (c.load()) {
      if (!stores.empty() && chance(30)) {
        // read back part of an earlier store
        const Cmd& s = stores[below(stores.size())];
        c.mem = s.mem + below(s.mem_last() - s.mem + 1);
        if (c.cvt()) c.mem &= ~1ull;
      } else {
        place_mem(c, kLoadArea + 0x800000);
      }
    } else {
      place_store(c);
    }
    place_spad(c, 0, kSpadWords);
    if (c.load() && c.mem_last() > kTopUnit) continue;
    add(c);
    if (!c.load()) stores.push_back(c);
    if (chance(5)) add_record((kRecordArea + 64 + below(64)) * kUnitBytes, random_word());
    if (chance(20)) {
      uint64_t block = kRingArea + below(16) * 8;
      fetch_todo_.push_back({block * kUnitBytes, 1 + int(below(8))});
    }
  }
  run();
  finish();
  clear_errors();
}

int main_body(Testbench& tb, int soak) {
  tb.reset();
  tb.phase_basic();
  tb.phase_strided();
  tb.phase_cvt_values();
  tb.phase_outstanding_reads();
  tb.phase_backpressure();
  tb.phase_outstanding_writes();
  tb.phase_errors();
  tb.phase_interlock();
  tb.phase_records();
  tb.phase_fetch();
  tb.phase_fetch_stop(false);
  tb.phase_fetch_stop(true);
  tb.phase_fetch_busy();
  tb.phase_soak(soak);
  return tb.failures;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = 1;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    const char* eq = strchr(arg, '=');
    if (eq) seed = strtoull(eq + 1, nullptr, 0);
  }
  int soak = 150;
  if (const char* arg = context->commandArgsPlusMatch("soak=")) {
    const char* eq = strchr(arg, '=');
    if (eq) soak = atoi(eq + 1);
  }
  printf("tb_dma seed %llu\n", (unsigned long long)seed);
  int failures;
  try {
    Testbench tb(context.get(), seed);
    failures = main_body(tb, soak);
  } catch (const std::exception& e) {
    printf("FAIL aborted: %s\n", e.what());
    return 1;
  }
  printf("%s tb_dma: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
