// Random mixed command streams checked against the model

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "qn_model_cmd.h"
#include "qn_step.h"
#include "qn_tb.h"

namespace {

// system memory
constexpr uint64_t kRing = 0x00D0000000ull;
constexpr uint64_t kSourceBf16 = 0x00D1000000ull;
constexpr uint64_t kSourceFp32 = 0x00D1100000ull;
constexpr uint64_t kSourceBytes = 0x40000;
constexpr uint64_t kSpecial = 0x00D1200000ull;
constexpr uint64_t kSpecialBytes = 0x4000;
constexpr uint64_t kMasterMem = 0x00D1300000ull;
constexpr uint64_t kTables = 0x00D1400000ull;
constexpr uint64_t kPoisonLoad = 0x00D1500000ull;
constexpr uint64_t kPoisonBytes = 0x8000;
constexpr uint64_t kArena = 0x00D2000000ull;
constexpr uint64_t kArenaBytes = 0x20000;
constexpr uint64_t kPoisonStore = 0x00D3000000ull;
constexpr uint64_t kNumpyOut = 0x00D4000000ull;
constexpr uint64_t kNumpySlot = 0x8000;
constexpr int kNumpySamples = 12;
constexpr uint64_t kAudit = 0x00D6000000ull;
constexpr uint64_t kRecords = 0x00D5000000ull;
constexpr uint32_t kRecordLog2 = 3;

// scratchpad
constexpr int kSpadArena = 2048;
constexpr int kMasterBase = 6144;
constexpr int kMasterWords = 256;

constexpr uint32_t kMseScale = 0x39800000u;  // 2^-12
constexpr uint32_t kHugeScale = 0x5D800000u; // 2^60, drives MSE_GRAD into the overflow check

// what a scratchpad word or a stored beat holds, as far as the generator knows
enum Tag : uint8_t { kUnknown, kBf16, kFp32, kMask, kRaw, kDirty, kMaster };

struct Span {
  int first;
  int words;
  int last() const { return first + words - 1; }
};

bool overlaps(const Span& a, const Span& b) {
  return a.words > 0 && b.words > 0 && a.first <= b.last() && b.first <= a.last();
}

int ceil_div(int a, int b) { return (a + b - 1) / b; }

struct Profile {
  const char* name;
  int segments;
  int commands;
  bool faults;
  bool step_transfer_errors;
  uint64_t cycle_limit;
  bool soft_resets = false;
  bool memory_heavy = false;
};

// An array command whose DUT result is stored for the NumPy bound check.
struct Sample {
  std::string op;
  std::vector<uint32_t> a_shape, b_shape, out_shape;
  std::vector<uint16_t> a, b;
  std::vector<uint32_t> init;
  uint64_t out_mem;
  bool fp32_out;
  int pads[4];
  // output element order for unpacking: word and lane of each element
  std::vector<std::pair<int, int>> places;
};

class Stream {
 public:
  Stream(Harness& tb, uint64_t seed, const Profile& profile)
      : tb_(tb), rng_(seed), profile_(profile), tag_(8192, kUnknown) {}

  void run();
  void run_case(const std::vector<QnCmd>& body);

 private:
  Harness& tb_;
  std::mt19937_64 rng_;
  Profile profile_;
  std::vector<uint8_t> tag_;
  std::unordered_map<uint64_t, uint8_t> beat_tag_;
  std::vector<int> recent_;
  std::vector<uint64_t> recent_beats_;
  std::unordered_set<uint64_t> segment_stores_;
  uint64_t stored_again_ = 0;
  uint64_t reloaded_ = 0;
  bool deferred_ = false;
  std::vector<QnCmd> deferred_cmds_;
  std::vector<Span> deferred_spans_;
  std::vector<Sample> samples_;
  int segment_ = 0;
  bool trace_ = std::string(Verilated::commandArgsPlusMatch("trace_stream")) == "+trace_stream";
  bool serial_ = std::string(Verilated::commandArgsPlusMatch("serial_stream")) == "+serial_stream";
  int overlap_from_ = plus_int("overlap_from=", 0);
  int overlap_to_ = plus_int("overlap_to=", 0);
  static int plus_int(const char* name, int fallback) {
    std::string match = Verilated::commandArgsPlusMatch(name);
    return match.empty() ? fallback : atoi(match.c_str() + strlen(name) + 1);
  }
  int table_slot_ = 0;
  bool record_error_ = false;
  bool transfer_error_open_ = false;
  int emitted_ = 0;
  uint64_t macs_ = 0;
  uint64_t mac_budget_ = 1500ull * QN_ARRAY_DIM * QN_ARRAY_DIM;
  std::unordered_map<std::string, int> counts_;

  // random helpers
  int pick(int lo, int hi) { return lo + int(rng_() % uint64_t(hi - lo + 1)); }
  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // command flow
  bool emit(const QnCmd& cmd, const char* what);
  bool in_step() const { return tb_.model->in_step(); }
  bool live() const { return !tb_.model->discarding(); }

  // scratchpad bookkeeping
  void set_tags(const Span& span, uint8_t tag);
  void drop_unknown_tags();
  int find_input(uint8_t tag, int words);
  int place_output(int words, const std::vector<Span>& inputs);
  uint64_t place_store(uint64_t bytes, uint64_t align);
  void store_words(int first, uint64_t mem, int words, uint8_t tag);
  void remember(int addr) {
    recent_.push_back(addr);
    if (recent_.size() > 12) recent_.erase(recent_.begin());
  }
  void count_store(uint64_t beat) {
    if (!segment_stores_.insert(beat).second) stored_again_++;
  }
  void remember_beat(uint64_t beat) {
    recent_beats_.push_back(beat);
    if (recent_beats_.size() > 12) recent_beats_.erase(recent_beats_.begin());
  }

  // setup and checks
  void prepare_memory();
  void static_errors();
  void add_error(uint64_t base, uint64_t bytes, uint8_t resp, bool reads, bool writes);
  void fetch_fault();
  void configure_axi();
  void settle();
  void audit();
  void housekeeping();
  void soft_reset_tail();
  void check_numpy();

  // generators
  void action();
  void load();
  void reload();
  void store();
  void early_audit();
  void conv(uint32_t op);
  void fc(uint32_t op);
  void vector();
  void mode_burst();
  void step_begin();
  void commit();
  void malformed();
  void poison();
  void sample_array(const QnCmd& cmd, const Span& out);
  void store_sample(const Span& out);
};

// memory image and static error ranges

void Stream::prepare_memory() {
  std::vector<uint16_t> bf16(kSourceBytes / 2);
  for (auto& value : bf16) value = qn_random_bf16(rng_, 1.0f);
  tb_.write_mem(kSourceBf16, bf16.data(), kSourceBytes);

  std::vector<uint32_t> fp32(kSourceBytes / 4);
  for (auto& value : fp32) value = qn_f32_bits(qn_bf16_to_f32(qn_random_bf16(rng_, 2.0f))) ^
                                   uint32_t(rng_() & 0xFFFF);
  tb_.write_mem(kSourceFp32, fp32.data(), kSourceBytes);

  // one value in eight is non-finite or far out of range
  static const uint16_t odd_values[] = {0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x7180, 0xF180};
  std::vector<uint16_t> special(kSpecialBytes / 2);
  for (auto& value : special)
    value = chance(12) ? odd_values[pick(0, 5)] : qn_random_bf16(rng_, 1.0f);
  tb_.write_mem(kSpecial, special.data(), kSpecialBytes);

  std::vector<uint32_t> masters(kMasterWords * 8);
  for (auto& value : masters) value = step::random_fp32(tb_, 0.5f);
  tb_.write_mem(kMasterMem, masters.data(), masters.size() * 4);

  // stored beats start as FP32 data so reloads of untouched beats are known
  std::vector<uint32_t> arena(kArenaBytes / 4);
  for (auto& value : arena) value = step::random_fp32(tb_, 1.0f);
  tb_.write_mem(kArena, arena.data(), kArenaBytes);
  for (uint64_t beat = 0; beat < kArenaBytes; beat += 32) beat_tag_[kArena + beat] = kFp32;

  std::vector<uint8_t> pattern(kArenaBytes);
  for (size_t i = 0; i < pattern.size(); i++) pattern[i] = uint8_t(i * 41 + 3);
  tb_.write_mem(kPoisonStore, pattern.data(), 0x4000);

  tb_.store_region(kArena, kArenaBytes);
  tb_.store_region(kPoisonStore, 0x4000);
  tb_.store_region(kNumpyOut, kNumpySlot * kNumpySamples);
  tb_.store_region(kAudit, 32ull * (kSpadArena + kMasterWords));

  if (!profile_.faults) return;
  record_error_ = chance(50);
  static_errors();
}

// The poison blocks answer with errors for the whole stream, because the model runs ahead of the
// DUT and cannot follow a range that changes while commands are in flight.
void Stream::static_errors() {
  add_error(kPoisonLoad, kPoisonBytes / 2, QnAxiMem::SLVERR, true, false);
  add_error(kPoisonLoad + kPoisonBytes / 2, kPoisonBytes / 2, QnAxiMem::DECERR, true, false);
  add_error(kPoisonStore, 0x2000, QnAxiMem::SLVERR, false, true);
  add_error(kPoisonStore + 0x2000, 0x2000, QnAxiMem::DECERR, false, true);
  if (record_error_) add_error(kRecords + 32 * 5, 32, QnAxiMem::SLVERR, false, true);
}

void Stream::add_error(uint64_t base, uint64_t bytes, uint8_t resp, bool reads, bool writes) {
  tb_.mem->add_error(base, bytes, resp, reads, writes);
  tb_.model->add_error_range(base, base + bytes - 1, resp, reads, writes);
}

// A ring fetch error a few commands ahead while the engine is idle. Only NOPs follow, because
// the model runs nothing until HALT_CLEAR and the tags would fall behind.
void Stream::fetch_fault() {
  uint32_t head = tb_.ring->head();
  uint32_t lost = (head + 2 + uint32_t(pick(0, 3))) & ~1u;
  add_error(tb_.ring->slot_addr(lost), 32, chance(50) ? QnAxiMem::SLVERR : QnAxiMem::DECERR, true,
            false);
  for (uint32_t i = head; i != lost + 3; i++) emit(qn_nop(), "NOP");
  std::string what = "fetch error at ring index " + std::to_string(lost & (tb_.ring->size() - 1));
  tb_.wait_idle_or_fail(200000, what);
  tb_.run_model();
  tb_.check_regs();
  tb_.check(tb_.apb->read(QN_REG_STATUS) & QN_STAT_HALTED, what + ": fetching not halted");

  tb_.mem->clear_errors();
  tb_.model->clear_error_ranges();
  static_errors();
  tb_.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_HALT_CLEAR);
  tb_.run_model();
  settle();
}

void Stream::configure_axi() {
  auto& config = tb_.mem->config;
  config.verbose = std::string(Verilated::commandArgsPlusMatch("axi_verbose")) == "+axi_verbose";
  config.read_latency = chance(30) ? pick(4, 30) : pick(60, 300);
  config.write_latency = chance(30) ? pick(4, 30) : pick(60, 300);
  config.latency_jitter = pick(0, 40);
  config.ar_stall = pick(0, 60);
  config.r_gap = pick(0, 60);
  config.aw_stall = pick(0, 60);
  config.w_stall = pick(0, 60);
  config.b_gap = pick(0, 60);
  config.interleave = pick(0, 90);
}

// scratchpad bookkeeping

void Stream::set_tags(const Span& span, uint8_t tag) {
  for (int w = span.first; w <= span.last(); w++) tag_[w] = tag;
}

// A command behind an error completion in a step may have run, so the words and beats it can
// write are unknown to the model. They must not be picked later as known inputs, because a commit
// table or gradient built from them leaves the outcome of the step unknown.
void Stream::drop_unknown_tags() {
  for (int w = 0; w < int(tag_.size()); w++)
    if (!tb_.model->spad_known(w)) tag_[w] = kUnknown;
  for (auto& entry : beat_tag_) {
    bool known = true;
    for (int b = 0; b < 32 && known; b++) known = tb_.model->mem_known(entry.first + b);
    if (!known) entry.second = kUnknown;
  }
}

// A run of words with one tag, at a random place inside a random run long enough.
int Stream::find_input(uint8_t tag, int words) {
  std::vector<Span> runs;
  int start = -1;
  for (int w = 0; w <= kSpadArena; w++) {
    bool match = w < kSpadArena && tag_[w] == tag;
    if (match && start < 0) start = w;
    if (!match && start >= 0) {
      if (w - start >= words) runs.push_back({start, w - start});
      start = -1;
    }
  }
  if (runs.empty()) return -1;
  const Span& run = runs[rng_() % runs.size()];
  return run.first + pick(0, run.words - words);
}

// Outputs land on recently used words half of the time, so producers and consumers overlap.
int Stream::place_output(int words, const std::vector<Span>& inputs) {
  if (words > kSpadArena) return -1;
  for (int attempt = 0; attempt < 40; attempt++) {
    int first;
    if (!recent_.empty() && chance(50))
      first = std::min(recent_[rng_() % recent_.size()] + pick(-8, 8), kSpadArena - words);
    else
      first = pick(0, kSpadArena - words);
    first = std::max(first, 0);
    Span out{first, words};
    bool clear = true;
    for (const auto& input : inputs) clear = clear && !overlaps(out, input);
    if (clear) return first;
  }
  return -1;
}

// Pushes one command to the DUT and the model. Returns true when the model ran it without a
// fault, which is when its outputs change the tags.
bool Stream::emit(const QnCmd& cmd, const char* what) {
  size_t before = tb_.model->events().size();
  uint32_t index = tb_.ring->head();

  // held back from the model until the soft reset tells which commands ran
  if (deferred_) {
    tb_.model->push_command(Harness::to_model(cmd));
    tb_.ring->push({cmd});
    deferred_cmds_.push_back(cmd);
    emitted_++;
    counts_[what]++;
    if (trace_)
      printf("  [%d.%d] ring %u %s %016" PRIx64 "_%016" PRIx64 " deferred\n", segment_, emitted_,
             index, what, cmd.hi, cmd.lo);
    return false;
  }

  bool behind_error = tb_.model->behind_error();
  tb_.push({cmd});
  if (behind_error) drop_unknown_tags();
  emitted_++;
  counts_[what]++;
  bool dispatched = false, faulted = false;
  std::string outcome;
  const auto& events = tb_.model->events();
  for (size_t i = before; i < events.size(); i++) {
    const auto& event = events[i];
    if (event.kind == qn::EventKind::Dispatched) dispatched = true;
    if (event.kind == qn::EventKind::Error) faulted = true;
    if (event.kind == qn::EventKind::Error) outcome += " error " + step::hex(event.cause);
    if (event.kind == qn::EventKind::Discarded) outcome += " discarded";
    if (event.kind == qn::EventKind::StepSkipped) outcome += " step skipped";
    if (event.kind == qn::EventKind::StepDone) outcome += " H_FLAGS " + step::hex(event.detail);
    if (event.kind == qn::EventKind::Uncertain) outcome += " uncertain";
  }
  if (serial_ && (emitted_ < overlap_from_ || emitted_ >= overlap_to_))
    tb_.wait_idle_or_fail(2000000, std::string("command ") + std::to_string(emitted_));
  if (trace_) {
    char text[200];
    snprintf(text, sizeof text, "  [%d.%d] ring %u %s %016" PRIx64 "_%016" PRIx64 "%s\n", segment_,
             emitted_, index, what, cmd.hi, cmd.lo, outcome.c_str());
    fputs(text, stdout);
  }
  return dispatched && !faulted;
}

// DMA

struct DmaShape {
  int len0, len1, len2, sstr1, sstr2;
  uint32_t mstr1, mstr2;
  int spad_extent() const { return (len2 - 1) * sstr2 + (len1 - 1) * sstr1 + len0; }
  int spad_word(int p, int r, int w) const { return p * sstr2 + r * sstr1 + w; }
};

// Rows and planes with gaps on either side. beats is the memory beats per word (2 with CVT),
// and every memory stride stays a multiple of it.
DmaShape dma_shape(std::mt19937_64& rng, int max_words, int beats) {
  auto pick = [&](int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); };
  DmaShape s;
  s.len0 = pick(1, 16);
  s.len1 = pick(0, 1) ? 1 : pick(2, 6);
  s.len2 = pick(0, 2) ? 1 : pick(2, 4);
  while (s.len0 * s.len1 * s.len2 > max_words) {
    if (s.len2 > 1) s.len2--;
    else if (s.len1 > 1) s.len1--;
    else s.len0--;
  }
  s.sstr1 = s.len1 > 1 ? s.len0 + (pick(0, 3) ? 0 : pick(1, 3)) : pick(0, 255);
  s.sstr2 = s.len2 > 1 ? (s.len1 - 1) * s.sstr1 + s.len0 + (pick(0, 3) ? 0 : pick(1, 3)) : 0;
  s.mstr1 = uint32_t(beats * (s.len0 + (pick(0, 2) ? 0 : pick(1, 4))));
  s.mstr2 = uint32_t(s.len1 * s.mstr1 + beats * (pick(0, 2) ? 0 : pick(1, 4)));
  return s;
}

uint64_t mem_extent(const DmaShape& s, int beats) {
  return 32ull * (uint64_t(s.len2 - 1) * s.mstr2 + uint64_t(s.len1 - 1) * s.mstr1 +
                  uint64_t(s.len0) * beats);
}

QnCmd dma_command(uint32_t op, uint32_t fmt, int spad, uint64_t mem, const DmaShape& s) {
  return qn_dma(op, fmt, uint32_t(spad), mem, s.len0, s.len1, s.len2, s.mstr1, s.mstr2,
                uint32_t(s.sstr1), uint32_t(s.sstr2));
}

void Stream::load() {
  int kind = pick(0, 9);
  bool cvt = kind >= 7;
  int beats = cvt ? 2 : 1;
  DmaShape s = dma_shape(rng_, 192, beats);
  int first = place_output(s.spad_extent(), {});
  if (first < 0) return;
  uint64_t base = kind <= 3 || kind == 6 ? kSourceBf16 : kSourceFp32;
  uint64_t extent = mem_extent(s, beats);
  uint64_t mem = base + 64 * (rng_() % ((kSourceBytes - extent) / 64 + 1));
  uint32_t fmt = kind <= 3 ? QN_FMT_BF16 : kind <= 5 ? QN_FMT_FP32 : kind == 6 ? QN_FMT_RAW
                                                                             : QN_FMT_BF16;
  uint8_t tag = fmt == QN_FMT_FP32 ? kFp32 : fmt == QN_FMT_RAW ? kRaw : kBf16;
  bool ran = emit(dma_command(cvt ? QN_OP_LOAD_CVT : QN_OP_LOAD, fmt, first, mem, s),
                  cvt ? "LOAD_CVT" : "LOAD");
  if (!ran) return;
  for (int p = 0; p < s.len2; p++)
    for (int r = 0; r < s.len1; r++)
      for (int w = 0; w < s.len0; w++) tag_[first + s.spad_word(p, r, w)] = tag;
  remember(first);
}

// Loads back beats that earlier stores wrote, so a load depends on a store of the stream.
void Stream::reload() {
  uint64_t start = kArena + 32 * (rng_() % (kArenaBytes / 32));
  if (!recent_beats_.empty() && chance(60)) start = recent_beats_[rng_() % recent_beats_.size()];
  uint8_t tag = beat_tag_[start];
  int beats = 1;
  while (beats < 32 && start + 32ull * beats < kArena + kArenaBytes &&
         beat_tag_[start + 32ull * beats] == tag)
    beats++;
  bool cvt = tag == kFp32 && start % 64 == 0 && beats >= 2 && chance(50);
  int words = cvt ? beats / 2 : beats;
  int first = place_output(words, {});
  if (first < 0 || tag == kUnknown) return;
  uint32_t fmt = QN_FMT_RAW;
  if (tag == kFp32 && !cvt) fmt = QN_FMT_FP32;
  if (tag == kBf16 || cvt) fmt = QN_FMT_BF16;
  QnCmd cmd = cvt ? qn_load_cvt(uint32_t(first), start, uint32_t(words))
                  : qn_load(fmt, uint32_t(first), start, uint32_t(words));
  if (!emit(cmd, "reload")) return;
  for (int b = 0; b < (cvt ? 2 * words : words); b++)
    reloaded_ += segment_stores_.count(start + 32ull * b);
  set_tags({first, words}, cvt ? kBf16 : fmt == QN_FMT_FP32 ? kFp32 : fmt == QN_FMT_RAW ? kRaw
                                                                                      : kBf16);
  remember(first);
  remember_beat(start);
}

void Stream::store() {
  bool cvt = chance(25);
  int beats = cvt ? 2 : 1;
  DmaShape s = dma_shape(rng_, 128, beats);
  bool masters = !cvt && chance(15);
  int region = masters ? kMasterWords : kSpadArena;
  int extent = s.spad_extent();
  if (extent > region) return;

  // prefer words with known contents
  int first = 0;
  for (int attempt = 0; attempt < 20; attempt++) {
    first = (masters ? kMasterBase : 0) + pick(0, region - extent);
    bool known = true;
    for (int p = 0; p < s.len2 && known; p++)
      for (int r = 0; r < s.len1 && known; r++)
        for (int w = 0; w < s.len0; w++)
          if (tag_[first + s.spad_word(p, r, w)] == kUnknown) known = false;
    if (known) break;
  }

  // Rows that overlap in memory now and then. The specification leaves open which value a beat
  // named twice by one command ends up with, so such beats become unknown to the generator.
  if (s.len1 > 1 && s.len0 > 1 && chance(8)) s.mstr1 = uint32_t(beats * pick(1, s.len0 - 1));
  if (s.len2 > 1 && chance(5)) s.mstr2 = s.mstr1;

  uint64_t bytes = mem_extent(s, beats);
  if (bytes > kArenaBytes) return;
  uint64_t mem = place_store(bytes, cvt ? 64 : 32);
  if (!emit(dma_command(cvt ? QN_OP_STORE_CVT : QN_OP_STORE, 0, first, mem, s),
            cvt ? "STORE_CVT" : "STORE"))
    return;

  std::unordered_map<uint64_t, int> named;
  std::unordered_map<uint64_t, uint8_t> written;
  for (int p = 0; p < s.len2; p++)
    for (int r = 0; r < s.len1; r++)
      for (int w = 0; w < s.len0; w++) {
        uint8_t tag = tag_[first + s.spad_word(p, r, w)];
        uint8_t value = cvt ? (tag == kBf16 ? uint8_t(kFp32) : uint8_t(kDirty))
                            : tag == kMaster ? uint8_t(kFp32) : tag;
        uint64_t beat = mem + 32ull * (uint64_t(p) * s.mstr2 + uint64_t(r) * s.mstr1) +
                        32ull * beats * w;
        for (int b = 0; b < beats; b++) {
          named[beat + 32ull * b]++;
          written[beat + 32ull * b] = value;
        }
      }
  for (const auto& entry : written) {
    beat_tag_[entry.first] = named[entry.first] > 1 ? uint8_t(kUnknown) : entry.second;
    count_store(entry.first);
  }
  remember_beat(mem);
}

// Half of the stores land on or next to beats that the stream stored or reloaded lately, so
// memory sees write-after-write and write-after-read between commands in flight.
uint64_t Stream::place_store(uint64_t bytes, uint64_t align) {
  uint64_t slots = (kArenaBytes - bytes) / align + 1;
  if (recent_beats_.empty() || !chance(50)) return kArena + align * (rng_() % slots);
  int64_t near = int64_t(recent_beats_[rng_() % recent_beats_.size()] - kArena) +
                 int64_t(align) * pick(-3, 3);
  near = std::max<int64_t>(0, std::min<int64_t>(near, int64_t(kArenaBytes - bytes)));
  return kArena + uint64_t(near) / align * align;
}

// One contiguous STORE whose beats take the given tag, or the word tags when the tag is kUnknown.
void Stream::store_words(int first, uint64_t mem, int words, uint8_t tag) {
  if (!emit(qn_store(uint32_t(first), mem, uint32_t(words)), "STORE")) return;
  for (int w = 0; w < words; w++) {
    beat_tag_[mem + 32ull * w] = tag == kUnknown ? tag_[first + w] : tag;
    count_store(mem + 32ull * w);
  }
  remember_beat(mem);
}

// A slice of the arena goes to its audit place early, so the audit at the end of the segment
// writes the same beats again, usually with other data.
void Stream::early_audit() {
  int first = pick(0, kSpadArena - 64);
  uint64_t mem = kAudit + 32ull * uint64_t(first);
  emit(qn_store(uint32_t(first), mem, uint32_t(pick(1, 64))), "audit");
}

// array commands

void Stream::conv(uint32_t op) {
  uint32_t k = uint32_t(chance(80) ? pick(1, 3) : pick(4, 7));
  uint32_t pad = uint32_t(pick(0, int(std::min(k - 1, 7u))));
  uint32_t edge = uint32_t(pick(0, 15));
  uint32_t pt = edge & QN_EDGE_TOP ? pad : 0, pb = edge & QN_EDGE_BOTTOM ? pad : 0;
  uint32_t pl = edge & QN_EDGE_LEFT ? pad : 0, pr = edge & QN_EDGE_RIGHT ? pad : 0;
  uint32_t cin = uint32_t(chance(70) ? pick(1, 4) : pick(5, 18));
  uint32_t cout = uint32_t(chance(70) ? pick(1, 8) : pick(9, 20));
  uint32_t h = uint32_t(pick(int(std::max(1u, k > pt + pb ? k - pt - pb : 1u)), 10));
  uint32_t w = uint32_t(pick(int(std::max(1u, k > pl + pr ? k - pl - pr : 1u)), 40));
  uint32_t oh = h + pt + pb - k + 1, ow = w + pl + pr - k + 1;
  bool fp32 = op == QN_OP_CONV_WGRAD || chance(40);

  uint32_t in_channels = op == QN_OP_CONV_BWD ? cout : cin;
  uint32_t out_channels = op == QN_OP_CONV_BWD ? cin : cout;
  uint64_t macs = uint64_t(cin) * cout * oh * ow * k * k;
  if (macs > mac_budget_) return;
  int kernel_words = ceil_div(int(cout), 16) * int(cin * k * k);
  int a_words = int(in_channels * h) * ceil_div(int(w), 16);
  int out_words = int(out_channels * oh) * ceil_div(int(ow), fp32 ? 8 : 16);

  int a = find_input(kBf16, a_words);
  int b, c;
  bool acc = false;
  if (op == QN_OP_CONV_WGRAD) {
    int b_words = int(cout * oh) * ceil_div(int(ow), 16);
    b = find_input(kBf16, b_words);
    if (a < 0 || b < 0) return;
    std::vector<Span> inputs = {{a, a_words}, {b, b_words}};
    c = -1;
    if (chance(40)) {
      c = find_input(kFp32, 2 * kernel_words);
      acc = c >= 0 && !overlaps({c, 2 * kernel_words}, inputs[0]) &&
            !overlaps({c, 2 * kernel_words}, inputs[1]);
    }
    if (!acc) c = place_output(2 * kernel_words, inputs);
    if (c < 0) return;
    out_words = 2 * kernel_words;
  } else {
    b = find_input(kBf16, kernel_words);
    if (a < 0 || b < 0) return;
    c = place_output(out_words, {{a, a_words}, {b, kernel_words}});
    if (c < 0) return;
  }

  QnCmd cmd = qn_conv(op, edge, pad, fp32, uint32_t(a), uint32_t(b), uint32_t(c), acc, cin, cout,
                      h, w, k);
  const char* name = op == QN_OP_CONV_FWD ? "CONV_FWD" : op == QN_OP_CONV_BWD ? "CONV_BWD"
                                                                          : "CONV_WGRAD";
  size_t samples = samples_.size();
  sample_array(cmd, {c, out_words});
  if (!emit(cmd, name)) {
    samples_.resize(samples);
    return;
  }
  macs_ += macs;
  set_tags({c, out_words}, fp32 ? kFp32 : kBf16);
  if (samples_.size() > samples) store_sample({c, out_words});
  remember(a);
  remember(c);
}

void Stream::fc(uint32_t op) {
  int images = chance(60) ? pick(1, 16) : pick(1, 4);
  int in = chance(70) ? pick(1, 48) : pick(49, 200);
  int out = op == QN_OP_FC_BWD ? pick(1, 16) : pick(1, 40);
  bool fp32 = op == QN_OP_OUTER || chance(50);
  uint64_t macs = uint64_t(images) * in * out;
  if (macs > mac_budget_) return;

  int a_words, b_words, c_words;
  if (op == QN_OP_FC_FWD) {
    a_words = out * ceil_div(in, 16);
    b_words = images * ceil_div(in, 16);
    c_words = images * ceil_div(out, fp32 ? 8 : 16);
  } else if (op == QN_OP_FC_BWD) {
    a_words = out * ceil_div(in, 16);
    b_words = images * ceil_div(out, 16);
    c_words = images * ceil_div(in, fp32 ? 8 : 16);
  } else {
    a_words = images * ceil_div(out, 16);
    b_words = images * ceil_div(in, 16);
    c_words = out * ceil_div(in, 8);
  }
  int a = find_input(kBf16, a_words);
  int b = find_input(kBf16, b_words);
  if (a < 0 || b < 0) return;
  std::vector<Span> inputs = {{a, a_words}, {b, b_words}};

  // ACC adds into FP32 values already in place
  bool acc = false;
  int c = -1;
  if (fp32 && chance(40)) {
    c = find_input(kFp32, c_words);
    acc = c >= 0 && !overlaps({c, c_words}, inputs[0]) && !overlaps({c, c_words}, inputs[1]);
  }
  if (!acc) c = place_output(c_words, inputs);
  if (c < 0) return;

  QnCmd cmd = qn_fc(op, fp32, uint32_t(a), uint32_t(b), uint32_t(c), acc, uint32_t(images),
                    uint32_t(in), uint32_t(out));
  const char* name = op == QN_OP_FC_FWD ? "FC_FWD" : op == QN_OP_FC_BWD ? "FC_BWD" : "OUTER";
  size_t samples = samples_.size();
  sample_array(cmd, {c, c_words});
  if (!emit(cmd, name)) {
    samples_.resize(samples);
    return;
  }
  macs_ += macs;
  set_tags({c, c_words}, fp32 ? kFp32 : kBf16);
  if (samples_.size() > samples) store_sample({c, c_words});
  remember(b);
  remember(c);
}

// vector commands

void Stream::vector() {
  static const struct {
    uint32_t op;
    const char* name;
  } kinds[] = {
      {QN_OP_BIAS_ADD, "BIAS_ADD"},       {QN_OP_BIAS_GRAD, "BIAS_GRAD"},
      {QN_OP_RELU, "RELU"},               {QN_OP_RELU_BWD, "RELU_BWD"},
      {QN_OP_SIGMOID, "SIGMOID"},         {QN_OP_SIGMOID_BWD, "SIGMOID_BWD"},
      {QN_OP_MAXPOOL, "MAXPOOL"},         {QN_OP_MAXPOOL_BWD, "MAXPOOL_BWD"},
      {QN_OP_AVGPOOL, "AVGPOOL"},         {QN_OP_AVGPOOL_BWD, "AVGPOOL_BWD"},
      {QN_OP_MSE_GRAD, "MSE_GRAD"},       {QN_OP_SCALE, "SCALE"},
      {QN_OP_CVT, "CVT"},                 {QN_OP_ADD, "ADD"},
  };
  const auto& kind = kinds[pick(0, 13)];
  uint32_t op = kind.op;
  bool pooling = op >= QN_OP_MAXPOOL && op <= QN_OP_AVGPOOL_BWD;
  int ch = chance(70) ? pick(1, 4) : pick(5, 20);
  int h = pooling ? 2 * pick(1, 4) : pick(1, 8);
  int w = pooling ? 2 * pick(1, 24) : pick(1, 48);
  bool a32 = chance(35), b32 = chance(35), c32 = chance(35);
  if (op == QN_OP_MAXPOOL || op == QN_OP_MAXPOOL_BWD) b32 = false;
  if (op == QN_OP_BIAS_GRAD) b32 = c32 = chance(80);

  auto map_words = [&](int rows, int cols, bool fp32) {
    return ch * rows * ceil_div(cols, fp32 ? 8 : 16);
  };
  auto vector_words = [&](bool fp32) { return ceil_div(ch, fp32 ? 8 : 16); };
  int full_a = map_words(h, w, a32), pooled_a = map_words(h / 2, w / 2, a32);
  int full_b = map_words(h, w, b32), mask_words = map_words(h / 2, w / 2, false);
  int full_c = map_words(h, w, c32), pooled_c = map_words(h / 2, w / 2, c32);

  int a_words = op == QN_OP_MAXPOOL_BWD || op == QN_OP_AVGPOOL_BWD ? pooled_a : full_a;
  int b_words = 0;
  uint8_t b_tag = b32 ? kFp32 : kBf16;
  bool b_output = false;
  switch (op) {
    case QN_OP_BIAS_ADD:
    case QN_OP_BIAS_GRAD:
      b_words = vector_words(b32);
      break;
    case QN_OP_RELU_BWD:
    case QN_OP_SIGMOID_BWD:
    case QN_OP_MSE_GRAD:
    case QN_OP_ADD:
      b_words = full_b;
      break;
    case QN_OP_MAXPOOL:
      b_words = mask_words;
      b_output = true;
      break;
    case QN_OP_MAXPOOL_BWD:
      b_words = mask_words;
      b_tag = kMask;
      break;
    default:
      break;
  }
  int c_words = op == QN_OP_BIAS_GRAD ? vector_words(c32)
                : op == QN_OP_MAXPOOL || op == QN_OP_AVGPOOL ? pooled_c
                                                             : full_c;

  int a = find_input(a32 ? kFp32 : kBf16, a_words);
  if (a < 0) return;
  std::vector<Span> inputs = {{a, a_words}};
  int b = 0;
  if (b_words && !b_output) {
    b = find_input(b_tag, b_words);
    if (b < 0) return;
    inputs.push_back({b, b_words});
  }

  // element-wise commands may write over an input of the same shape and format
  bool elementwise = op == QN_OP_BIAS_ADD || op == QN_OP_RELU || op == QN_OP_RELU_BWD ||
                     op == QN_OP_SIGMOID || op == QN_OP_SIGMOID_BWD || op == QN_OP_MSE_GRAD ||
                     op == QN_OP_SCALE || op == QN_OP_CVT || op == QN_OP_ADD;
  // The other input must miss the overwritten one or match it exactly, because a partial
  // overlap leaves output words unspecified.
  bool two_maps = op == QN_OP_RELU_BWD || op == QN_OP_SIGMOID_BWD || op == QN_OP_MSE_GRAD ||
                  op == QN_OP_ADD;
  auto disjoint = [&](int x, int y) {
    return !overlaps({x, a_words}, {y, b_words}) || (x == y && a_words == b_words && a32 == b32);
  };
  int c = -1;
  if (elementwise && chance(25) && a32 == c32 && (inputs.size() < 2 || disjoint(a, b)))
    c = a;
  else if (two_maps && chance(15) && b32 == c32 && disjoint(a, b))
    c = b;
  if (c < 0) {
    if (b_output) {
      b = place_output(b_words, inputs);
      if (b < 0) return;
      inputs.push_back({b, b_words});
    }
    c = place_output(c_words, inputs);
    if (c < 0) return;
  }

  uint32_t imm = 0;
  if (op == QN_OP_MSE_GRAD) imm = kMseScale;
  if (op == QN_OP_SCALE) imm = qn_f32_bits(qn_bf16_to_f32(qn_random_bf16(rng_, 4.0f)));
  if (op == QN_OP_MSE_GRAD && profile_.faults && in_step() && chance(15)) imm = kHugeScale;

  QnCmd cmd = qn_vec(op, a32, b32, c32, uint32_t(a), uint32_t(b), uint32_t(c), uint32_t(ch),
                     uint32_t(h), uint32_t(w), imm);
  if (!emit(cmd, kind.name)) return;
  set_tags({c, c_words}, c32 ? kFp32 : kBf16);
  if (b_output) set_tags({b, b_words}, kMask);
  remember(a);
  remember(c);
}

// Array commands of different modes with no dependence between them.
void Stream::mode_burst() {
  static const uint32_t ops[] = {QN_OP_CONV_FWD, QN_OP_CONV_BWD, QN_OP_CONV_WGRAD,
                                 QN_OP_FC_FWD,   QN_OP_FC_BWD,   QN_OP_OUTER};
  int count = pick(2, 4);
  uint32_t previous = 0;
  for (int i = 0; i < count; i++) {
    uint32_t op;
    do op = ops[pick(0, 5)];
    while (op == previous);
    previous = op;
    if (op <= QN_OP_CONV_WGRAD)
      conv(op);
    else
      fc(op);
  }
}

// steps

void Stream::step_begin() {
  emit(qn_step_begin(), "STEP_BEGIN");
  transfer_error_open_ = false;
}

// Gradient buffers, masters and copies are disjoint, and the table is loaded right before
// the COMMIT so nothing can overwrite it.
void Stream::commit() {
  int entries = pick(1, 3);
  std::vector<Span> taken;
  std::vector<QnCmd> table;
  std::vector<Span> copies, masters;
  bool bad_table = profile_.faults && chance(12);

  for (int i = 0; i < entries; i++) {
    int count = 16 * pick(1, 8);
    int grad = -1;
    for (int attempt = 0; attempt < 10 && grad < 0; attempt++) {
      grad = find_input(kFp32, count / 8);
      for (const auto& span : taken)
        if (grad >= 0 && overlaps({grad, count / 8}, span)) grad = -1;
    }
    if (grad < 0) continue;
    taken.push_back({grad, count / 8});

    int master = -1;
    for (int attempt = 0; attempt < 20 && master < 0; attempt++) {
      master = kMasterBase + pick(0, kMasterWords - count / 8);
      for (const auto& span : masters)
        if (overlaps({master, count / 8}, span)) master = -1;
    }
    if (master < 0) continue;
    masters.push_back({master, count / 8});

    int copy = place_output(count / 16, taken);
    if (copy < 0) continue;
    taken.push_back({copy, count / 16});
    copies.push_back({copy, count / 16});

    uint32_t eta = qn_f32_bits(0.01f * float(pick(1, 200)));
    uint32_t entry_count = uint32_t(count);
    if (bad_table && i == 0) {
      switch (pick(0, 3)) {
        case 0: eta = 0x7FC00000u; break;
        case 1: eta = 0xFF800000u; break;
        case 2: entry_count = uint32_t(count + 8); break;
        default: entry_count = 0; break;
      }
    }
    table.push_back(qn_table_entry(uint32_t(grad), uint32_t(master), uint32_t(copy), entry_count,
                                   eta));
  }
  // Without a usable entry the step updates two master words from words past the arena.
  if (table.empty()) {
    constexpr int kGrad = kSpadArena + 8, kCopy = kSpadArena + 12;
    emit(qn_load(QN_FMT_FP32, kGrad, kSourceFp32, 2), "LOAD");
    copies = {{kCopy, 1}};
    masters = {{kMasterBase, 2}};
    taken = {{kGrad, 2}, {kCopy, 1}};
    table.push_back(qn_table_entry(kGrad, kMasterBase, kCopy, 16, 0x3C23D70Au));
  }

  // The masters go out before the COMMIT as well, to the beats they go to after it, so the
  // store behind the barrier must land last.
  std::vector<uint64_t> early_masters;
  if (chance(25))
    for (const auto& span : masters) {
      uint64_t dest = place_store(32ull * uint64_t(span.words), 32);
      early_masters.push_back(dest);
      store_words(span.first, dest, span.words, kFp32);
    }

  int table_words = int(table.size());
  int where = place_output(table_words, taken);
  if (where < 0) where = kSpadArena;
  uint64_t mem = kTables + 256ull * uint64_t(table_slot_++ % 4096);
  step::write_table(tb_, mem, table);
  if (emit(qn_load(QN_FMT_RAW, uint32_t(where), mem, uint32_t(table_words)), "table") &&
      where < kSpadArena)
    set_tags({where, table_words}, kRaw);
  size_t before = tb_.model->events().size();
  emit(qn_commit(uint32_t(where), uint32_t(table_words)), "COMMIT");
  transfer_error_open_ = false;

  // The model knows whether the masters moved, and the copies are BF16 only then.
  bool committed = false;
  const auto& events = tb_.model->events();
  for (size_t i = before; i < events.size(); i++)
    if (events[i].kind == qn::EventKind::StepDone) committed = !(events[i].detail & QN_HF_SKIPPED);
  if (committed)
    for (const auto& span : copies)
      if (span.first < kSpadArena) set_tags(span, kBf16);
  if (deferred_) deferred_spans_.insert(deferred_spans_.end(), copies.begin(), copies.end());

  // read back the masters and copies now and then
  if (chance(50) || !early_masters.empty()) {
    for (const auto& span : copies)
      store_words(span.first, place_store(32ull * uint64_t(span.words), 32), span.words, kUnknown);
    for (size_t i = 0; i < masters.size(); i++) {
      uint64_t bytes = 32ull * uint64_t(masters[i].words);
      uint64_t dest = i < early_masters.size() ? early_masters[i] : place_store(bytes, 32);
      store_words(masters[i].first, dest, masters[i].words, kFp32);
    }
  }
}

// faults

void Stream::malformed() {
  int choice = pick(0, 9);
  QnCmd cmd;
  switch (choice) {
    case 0: cmd = qn_load(QN_FMT_BF16, 0, kSourceBf16, 4).set(QN_F_OP, 0x05); break;
    case 1: cmd = qn_load(QN_FMT_BF16, 0, kSourceBf16, 4).set(QN_F_OP, 0x3F); break;
    case 2: cmd = qn_load(QN_FMT_BF16, 6100, kSourceBf16, 64); break;
    case 3: cmd = qn_conv_fwd(0, 0, false, 0, 64, 512, 1, 1, 2, 8, 3); break;
    case 4: cmd = qn_fc_fwd(false, 0, 64, 512, true, 2, 16, 4); break;
    case 5: cmd = qn_maxpool({0, false}, {256, false}, {512, false}, 1, 3, 8); break;
    case 6: cmd = qn_load_cvt(0, kSourceFp32 + 32, 2); break;
    case 7:
      cmd = in_step() ? qn_step_begin() : qn_commit(0, 1);
      break;
    case 8:
      cmd = in_step() ? qn_load(QN_FMT_FP32, kMasterBase, kMasterMem, 2)
                      : qn_load(QN_FMT_BF16, kMasterBase, kMasterMem, 2);
      break;
    default: cmd = qn_conv_fwd(0xF, 3, false, 0, 64, 512, 1, 1, 4, 16, 3); break;
  }
  emit(cmd, "malformed");
}

// Loads and stores that meet an error response, and loads of non-finite data.
void Stream::poison() {
  int choice = pick(0, 2);
  if (in_step() && !profile_.step_transfer_errors) choice = 2;
  int words = pick(1, 24);
  int first = place_output(words, {});
  if (first < 0) return;
  if (choice == 0) {
    // a load that faults leaves its words unspecified
    bool dispatched = live();
    transfer_error_open_ = !in_step();
    uint64_t mem = kPoisonLoad + 32 * (rng_() % (kPoisonBytes / 32 - uint64_t(words)));
    emit(qn_load(QN_FMT_BF16, uint32_t(first), mem, uint32_t(words)), "poisoned LOAD");
    if (dispatched) set_tags({first, words}, kUnknown);
  } else if (choice == 1) {
    transfer_error_open_ = !in_step();
    uint64_t mem = kPoisonStore + 32 * (rng_() % (0x4000 / 32 - uint64_t(words)));
    emit(qn_store(uint32_t(first), mem, uint32_t(words)), "poisoned STORE");
  } else {
    uint64_t mem = kSpecial + 32 * (rng_() % (kSpecialBytes / 32 - uint64_t(words)));
    if (emit(qn_load(QN_FMT_BF16, uint32_t(first), mem, uint32_t(words)), "non-finite LOAD"))
      set_tags({first, words}, kDirty);
  }
}

// NumPy bound of stored array results

// Operand values as the model holds them before the command runs.
std::vector<uint16_t> model_bf16(Harness& tb, int base, int rows, int cols) {
  std::vector<uint16_t> values(size_t(rows) * cols);
  int row_words = ceil_div(cols, 16);
  for (int r = 0; r < rows; r++)
    for (int x = 0; x < cols; x++) {
      const auto& word = tb.model->spad_word(base + r * row_words + x / 16);
      values[size_t(r) * cols + x] = uint16_t(word[2 * (x % 16)] | word[2 * (x % 16) + 1] << 8);
    }
  return values;
}

bool model_known(Harness& tb, int base, int words) {
  for (int w = base; w < base + words; w++)
    if (!tb.model->spad_known(w)) return false;
  return true;
}

void Stream::sample_array(const QnCmd& cmd, const Span& out) {
  if (int(samples_.size()) >= kNumpySamples || !live() || deferred_ || !chance(30)) return;
  uint32_t op = cmd.opcode();
  bool acc = cmd.get(QN_F_ARR_ACC) != 0;
  Sample s;
  s.fp32_out = cmd.get(QN_F_ARR_FP32) != 0 || op == QN_OP_CONV_WGRAD || op == QN_OP_OUTER;
  int a = int(cmd.get(QN_F_ARR_A)), b = int(cmd.get(QN_F_ARR_B)), c = int(cmd.get(QN_F_ARR_C));
  int lanes = s.fp32_out ? 8 : 16;
  std::fill(s.pads, s.pads + 4, 0);

  if (op <= QN_OP_CONV_WGRAD) {
    int edge = int(cmd.get(QN_F_ARR_EDGE)), pad = int(cmd.get(QN_F_ARR_PAD));
    int cin = int(cmd.get(QN_F_CONV_CIN)) + 1, cout = int(cmd.get(QN_F_CONV_COUT)) + 1;
    int h = int(cmd.get(QN_F_CONV_H)) + 1, w = int(cmd.get(QN_F_CONV_W)) + 1;
    int k = int(cmd.get(QN_F_CONV_K)) + 1;
    s.pads[0] = edge & QN_EDGE_TOP ? pad : 0;
    s.pads[1] = edge & QN_EDGE_BOTTOM ? pad : 0;
    s.pads[2] = edge & QN_EDGE_LEFT ? pad : 0;
    s.pads[3] = edge & QN_EDGE_RIGHT ? pad : 0;
    int oh = h + s.pads[0] + s.pads[1] - k + 1, ow = w + s.pads[2] + s.pads[3] - k + 1;
    int in_channels = op == QN_OP_CONV_BWD ? cout : cin;
    s.a = model_bf16(tb_, a, in_channels * h, w);
    s.a_shape = {uint32_t(in_channels), uint32_t(h), uint32_t(w)};
    if (!model_known(tb_, a, in_channels * h * ceil_div(w, 16))) return;

    if (op == QN_OP_CONV_WGRAD) {
      s.op = "conv_wgrad";
      s.b = model_bf16(tb_, b, cout * oh, ow);
      s.b_shape = {uint32_t(cout), uint32_t(oh), uint32_t(ow)};
      if (!model_known(tb_, b, cout * oh * ceil_div(ow, 16))) return;
      s.out_shape = {uint32_t(cout), uint32_t(cin), uint32_t(k), uint32_t(k)};
      for (int co = 0; co < cout; co++)
        for (int ci = 0; ci < cin; ci++)
          for (int tap = 0; tap < k * k; tap++)
            s.places.push_back({2 * ((co / 16 * cin + ci) * k * k + tap) + (co % 16) / 8, co % 8});
    } else {
      s.op = op == QN_OP_CONV_FWD ? "conv_fwd" : "conv_bwd";
      // kernel words (tile, ci, tap) with lane co, to (COUT, CIN, K, K)
      s.b.resize(size_t(cout) * cin * k * k);
      for (int co = 0; co < cout; co++)
        for (int ci = 0; ci < cin; ci++)
          for (int tap = 0; tap < k * k; tap++) {
            const auto& word = tb_.model->spad_word(b + (co / 16 * cin + ci) * k * k + tap);
            s.b[(size_t(co) * cin + ci) * k * k + tap] =
                uint16_t(word[2 * (co % 16)] | word[2 * (co % 16) + 1] << 8);
          }
      s.b_shape = {uint32_t(cout), uint32_t(cin), uint32_t(k), uint32_t(k)};
      if (!model_known(tb_, b, ceil_div(cout, 16) * cin * k * k)) return;
      int out_channels = op == QN_OP_CONV_BWD ? cin : cout;
      s.out_shape = {uint32_t(out_channels), uint32_t(oh), uint32_t(ow)};
      int row_words = ceil_div(ow, lanes);
      for (int ch = 0; ch < out_channels; ch++)
        for (int y = 0; y < oh; y++)
          for (int x = 0; x < ow; x++)
            s.places.push_back({(ch * oh + y) * row_words + x / lanes, x % lanes});
    }
  } else {
    int images = int(cmd.get(QN_F_FC_IMG)) + 1, in = int(cmd.get(QN_F_FC_IN)) + 1;
    int outs = int(cmd.get(QN_F_FC_OUT)) + 1;
    int rows = 0, cols = 0;
    if (op == QN_OP_FC_FWD) {
      s.op = "fc_fwd";
      s.a = model_bf16(tb_, a, outs, in);
      s.a_shape = {uint32_t(outs), uint32_t(in)};
      s.b = model_bf16(tb_, b, images, in);
      s.b_shape = {uint32_t(images), uint32_t(in)};
      rows = images;
      cols = outs;
    } else if (op == QN_OP_FC_BWD) {
      s.op = "fc_bwd";
      s.a = model_bf16(tb_, a, outs, in);
      s.a_shape = {uint32_t(outs), uint32_t(in)};
      s.b = model_bf16(tb_, b, images, outs);
      s.b_shape = {uint32_t(images), uint32_t(outs)};
      rows = images;
      cols = in;
    } else {
      s.op = "outer";
      s.a = model_bf16(tb_, a, images, outs);
      s.a_shape = {uint32_t(images), uint32_t(outs)};
      s.b = model_bf16(tb_, b, images, in);
      s.b_shape = {uint32_t(images), uint32_t(in)};
      rows = outs;
      cols = in;
    }
    int a_words = int(s.a_shape[0]) * ceil_div(int(s.a_shape[1]), 16);
    int b_words = int(s.b_shape[0]) * ceil_div(int(s.b_shape[1]), 16);
    if (!model_known(tb_, a, a_words) || !model_known(tb_, b, b_words)) return;
    s.out_shape = {uint32_t(rows), uint32_t(cols)};
    int row_words = ceil_div(cols, lanes);
    for (int r = 0; r < rows; r++)
      for (int x = 0; x < cols; x++) s.places.push_back({r * row_words + x / lanes, x % lanes});
  }

  // the value at C before an ACC command, as the model holds it
  if (acc) {
    if (!model_known(tb_, c, out.words)) return;
    for (const auto& place : s.places) {
      const auto& word = tb_.model->spad_word(c + place.first);
      uint32_t value;
      memcpy(&value, &word[4 * place.second], 4);
      s.init.push_back(value);
    }
  }
  s.out_mem = kNumpyOut + kNumpySlot * samples_.size();
  if (uint64_t(out.words) * 32 > kNumpySlot) return;
  samples_.push_back(s);
}

// The result goes out right behind its command, in rows of at most 64 words.
void Stream::store_sample(const Span& out) {
  uint64_t mem = samples_.back().out_mem;
  for (int done = 0; done < out.words; done += 64) {
    int words = std::min(64, out.words - done);
    emit(qn_store(uint32_t(out.first + done), mem + 32ull * done, uint32_t(words)), "STORE");
  }
}

void Stream::check_numpy() {
  step::NumpyCheck numpy(std::string("stream_") + profile_.name);
  int index = 0;
  for (const auto& s : samples_) {
    std::string name = "sample" + std::to_string(index++);
    // skip samples whose STORE the model discarded
    bool stored = true;
    for (const auto& place : s.places)
      stored = stored && tb_.model->mem_known(s.out_mem + 32ull * place.first);
    if (!stored) continue;

    std::vector<uint32_t> result;
    std::vector<uint16_t> narrow;
    for (const auto& place : s.places) {
      uint64_t addr = s.out_mem + 32ull * place.first + (s.fp32_out ? 4 : 2) * place.second;
      if (s.fp32_out) {
        result.push_back(tb_.mem->read32(addr));
      } else {
        uint16_t value;
        tb_.mem->read(addr, &value, 2);
        narrow.push_back(value);
      }
    }
    std::string a = numpy.save(name + "_a", "<u2", s.a_shape, s.a.data(), s.a.size() * 2);
    std::string b = numpy.save(name + "_b", "<u2", s.b_shape, s.b.data(), s.b.size() * 2);
    std::string out =
        s.fp32_out
            ? numpy.save(name + "_y", "<u4", s.out_shape, result.data(), result.size() * 4)
            : numpy.save(name + "_y", "<u2", s.out_shape, narrow.data(), narrow.size() * 2);
    std::string options = "--pad " + std::to_string(s.pads[0]) + " " + std::to_string(s.pads[1]) +
                          " " + std::to_string(s.pads[2]) + " " + std::to_string(s.pads[3]);
    if (!s.fp32_out) options += " --bf16-out";
    if (!s.init.empty())
      options += " --init " + numpy.save(name + "_init", "<u4", s.out_shape, s.init.data(),
                                         s.init.size() * 4);
    numpy.run(s.op, a, b, out, options);
  }
  numpy.finish(tb_);
}

// segments

void Stream::settle() {
  audit();
  segment_stores_.clear();
  transfer_error_open_ = false;
  std::string what = std::string("segment ") + std::to_string(segment_) + " of " + profile_.name;
  tb_.wait_idle_or_fail(2000000, what);
  tb_.run_model();
  tb_.check_regs();
  tb_.check(bool(tb_.top->irq) == tb_.model->irq(), what + ": irq differs from the model");
  tb_.check_memory();
}

// Every word of the arena and the masters goes to memory at the end of a segment, so a wrong
// word is seen in the segment that wrote it and not only when a later store picks it.
void Stream::audit() {
  for (int first = 0; first < kSpadArena; first += 64)
    emit(qn_store(uint32_t(first), kAudit + 32ull * uint64_t(first), 64), "audit");
  for (int first = 0; first < kMasterWords; first += 64)
    emit(qn_store(uint32_t(kMasterBase + first), kAudit + 32ull * uint64_t(kSpadArena + first), 64),
         "audit");
}

// Between segments firmware clears causes and the pending flag, and moves the loss scale.
void Stream::housekeeping() {
  if (chance(60)) tb_.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);
  if (tb_.apb->read(QN_REG_STATUS) & QN_STAT_PENDING)
    tb_.write_reg(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
  if (chance(30)) tb_.write_reg(QN_REG_LS_EXP, uint32_t(pick(-4, 30)) & 0xFF);
  if (chance(20)) tb_.write_reg(QN_REG_LS_INTERVAL, uint32_t(pick(1, 3)));
  if (chance(20))
    tb_.write_reg(QN_REG_CLIP, chance(50) ? 0x7F800000u : qn_f32_bits(0.05f * pick(1, 40)));
  if (chance(40)) configure_axi();
}

// A soft reset lands while a short tail of commands runs. The engine is idle before the tail,
// so the reset can only drop tail commands, and the model runs exactly the ones before the
// RING_TAIL that the reset leaves. Outputs of the tail become unknown to the generator whether
// they ran or not.
void Stream::soft_reset_tail() {
  if (!live() || tb_.model->behind_error()) return;
  uint32_t start = tb_.ring->head();
  size_t count = size_t(pick(2, 8));
  tb_.write_reg(QN_REG_IRQ_STATUS, QN_IRQ_ALL);

  // No faults other than a bad commit table, and no NumPy samples, in the tail. A COMMIT in
  // the tail lets the reset meet a running COMMIT, which must finish with its record.
  deferred_ = true;
  deferred_cmds_.clear();
  deferred_spans_.clear();
  bool step_open = in_step();

  // The model holds the whole tail in its ring without running it, so the tail must fit.
  size_t room = tb_.ring->size() - 2;
  for (int attempt = 0; attempt < 40 && deferred_cmds_.size() < count; attempt++) {
    int roll = attempt == 0 && step_open && chance(40) ? 0 : pick(0, 99);
    if (roll < 10 && deferred_cmds_.size() + 14 > room) {
      continue;
    } else if (roll < 10 && step_open) {
      commit();
      step_open = false;
    } else if (roll < 10) {
      step_begin();
      step_open = true;
    } else if (roll < 25)
      load();
    else if (roll < 35)
      reload();
    else if (roll < 55)
      store();
    else if (roll < 65)
      conv(QN_OP_CONV_FWD + uint32_t(pick(0, 2)));
    else if (roll < 75)
      fc(QN_OP_FC_FWD + uint32_t(pick(0, 2)));
    else
      vector();
  }
  deferred_ = false;
  int roll = pick(0, 9);
  tb_.run_cycles(uint64_t(roll < 4 ? pick(0, 300) : roll < 8 ? pick(300, 1500) : pick(1500, 4000)));

  std::string what = "soft reset in segment " + std::to_string(segment_);
  bool committing = tb_.apb->read(QN_REG_STATUS) & QN_STAT_COMMITTING;
  tb_.apb->write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);
  uint64_t end = tb_.cycles + 1000000;
  while (tb_.apb->read(QN_REG_STATUS) & QN_STAT_SOFT_RESET) {
    tb_.check(tb_.cycles < end, what + " never finished");
    tb_.run_cycles(16);
  }
  tb_.check(tb_.mem->idle(), what + ": AXI transactions outstanding after it finished");
  uint32_t mask = tb_.ring->size() - 1;
  uint32_t ran = (tb_.apb->read(QN_REG_RING_TAIL) - start) & mask;
  tb_.check(ran <= deferred_cmds_.size(), what + ": RING_TAIL outside the tail");
  tb_.note(what + " ran " + std::to_string(ran) + " of " +
           std::to_string(deferred_cmds_.size()) + " commands" +
           (committing ? ", COMMIT running" : ""));
  tb_.run_model(int(ran));
  tb_.model->apb_write(QN_REG_CTRL, QN_CTRL_SOFT_RESET);

  // The model stops at the dispatched count and never sees BUSY fall, so IDLE is cleared on
  // the DUT once it has been seen.
  uint32_t causes = tb_.apb->read(QN_REG_IRQ_STATUS);
  tb_.check(causes & QN_IRQ_IDLE, what + ": IDLE cause not raised by the drain");
  if (!(tb_.model->apb_read(QN_REG_IRQ_STATUS) & QN_IRQ_IDLE))
    tb_.apb->write(QN_REG_IRQ_STATUS, QN_IRQ_IDLE);

  for (const auto& cmd : deferred_cmds_) {
    qn::Command model_cmd = Harness::to_model(cmd);
    uint32_t op = cmd.opcode();
    if (op == QN_OP_LOAD || op == QN_OP_LOAD_CVT) {
      qn::DmaFields f(model_cmd);
      f.for_each_beat([&](int addr, uint64_t) { tag_[addr] = kUnknown; });
    } else if (op == QN_OP_STORE || op == QN_OP_STORE_CVT) {
      qn::DmaFields f(model_cmd);
      f.for_each_beat([&](int, uint64_t beat) {
        for (int b = 0; b < f.beat_span(); b += 32) beat_tag_[beat + b] = kUnknown;
      });
    } else {
      for (const auto& operand : qn::command_operands(model_cmd))
        if (operand.output) set_tags({operand.first, operand.last - operand.first + 1}, kUnknown);
    }
  }
  for (const auto& span : deferred_spans_) set_tags(span, kUnknown);
  deferred_cmds_.clear();
  deferred_spans_.clear();

  // firmware drops the rest of the tail and carries on
  tb_.write_reg(QN_REG_RING_TAIL, tb_.ring->head());
  tb_.enable();
  tb_.check_regs();
  tb_.check(bool(tb_.top->irq) == tb_.model->irq(), what + ": irq differs from the model");
  tb_.check_memory();
}

// A transfer error outside a step is recorded when its command completes, so ERR_INDEX takes
// whichever fault comes last in time. No other fault follows it before the next barrier.
void Stream::action() {
  if (profile_.memory_heavy && chance(35)) {
    if (chance(55))
      store();
    else
      reload();
    return;
  }
  int roll = pick(0, 99);
  bool faults = profile_.faults && !transfer_error_open_;
  if (faults && roll < 4)
    malformed();
  else if (faults && roll < 9)
    poison();
  else if (roll < 22)
    load();
  else if (roll < 27)
    reload();
  else if (roll < 37)
    store();
  else if (roll < 38)
    early_audit();
  else if (roll < 50)
    conv(QN_OP_CONV_FWD + uint32_t(pick(0, 2)));
  else if (roll < 60)
    fc(QN_OP_FC_FWD + uint32_t(pick(0, 2)));
  else if (roll < 85)
    vector();
  else if (roll < 90)
    mode_burst();
  else if (!in_step())
    step_begin();
  else
    commit();
}

void Stream::run() {
  tb_.watchdog = profile_.cycle_limit;
  step::configure(tb_, kRing, uint32_t(pick(4, 7)), kRecords, kRecordLog2);
  tb_.write_reg(QN_REG_LS_INTERVAL, uint32_t(pick(1, 3)));
  tb_.write_reg(QN_REG_LS_EXP, uint32_t(pick(0, 20)));
  if (chance(50)) tb_.write_reg(QN_REG_CLIP, qn_f32_bits(0.5f));
  configure_axi();
  prepare_memory();
  tb_.enable();

  // fill the arena and the masters so nothing starts unknown
  emit(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kSourceBf16, 1024), "LOAD");
  emit(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, 1024, kSourceFp32, 1024), "LOAD");
  emit(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kMasterBase, kMasterMem, kMasterWords), "LOAD");
  set_tags({0, 1024}, kBf16);
  set_tags({1024, 1024}, kFp32);
  set_tags({kMasterBase, kMasterWords}, kMaster);

  for (segment_ = 0; segment_ < profile_.segments; segment_++) {
    for (int i = 0; i < profile_.commands; i++) action();
    if (in_step() && chance(70)) commit();
    settle();
    housekeeping();
    if (profile_.soft_resets && chance(50)) {
      soft_reset_tail();
      housekeeping();
    }
    if (profile_.faults && !in_step() && chance(30)) {
      fetch_fault();
      housekeeping();
    }
  }
  if (in_step()) commit();
  settle();

  std::string summary = std::to_string(emitted_) + " commands, " + std::to_string(macs_) +
                        " products, " + std::to_string(stored_again_) + " beats stored again and " +
                        std::to_string(reloaded_) + " reloaded within a segment:";
  std::vector<std::pair<std::string, int>> sorted(counts_.begin(), counts_.end());
  std::sort(sorted.begin(), sorted.end());
  for (const auto& entry : sorted)
    summary += " " + entry.first + " " + std::to_string(entry.second);
  tb_.note(summary);
  tb_.check_all();
  check_numpy();
}

// A short fixed command list on the same memory image and filled scratchpad as the streams.
void Stream::run_case(const std::vector<QnCmd>& body) {
  tb_.watchdog = profile_.cycle_limit;
  step::configure(tb_, kRing, 6, kRecords, kRecordLog2);
  prepare_memory();
  tb_.enable();
  emit(qn_dma_block(QN_OP_LOAD, QN_FMT_BF16, 0, kSourceBf16, 1024), "LOAD");
  emit(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, 1024, kSourceFp32, 1024), "LOAD");
  emit(qn_dma_block(QN_OP_LOAD, QN_FMT_FP32, kMasterBase, kMasterMem, kMasterWords), "LOAD");
  settle();
  for (const auto& cmd : body) emit(cmd, "case");
  settle();
  tb_.check_all();
}

void run_stream(Harness& tb, uint64_t variant, const Profile& profile) {
  Stream stream(tb, tb.seed * 1000003ull + variant, profile);
  stream.run();
}

}  // namespace

QN_TEST(stream_mixed_a) { run_stream(tb, 1, {"mixed_a", 6, 30, false, false, 6000000}); }
QN_TEST(stream_mixed_b) { run_stream(tb, 2, {"mixed_b", 6, 30, false, false, 6000000}); }
QN_TEST(stream_mixed_c) { run_stream(tb, 3, {"mixed_c", 6, 30, false, false, 6000000}); }
QN_TEST(stream_faults_a) { run_stream(tb, 4, {"faults_a", 6, 30, true, true, 6000000}); }
QN_TEST(stream_faults_b) { run_stream(tb, 5, {"faults_b", 6, 30, true, true, 6000000}); }

// transfer errors only outside steps, so the other faults are still exercised
QN_TEST(stream_faults_c) { run_stream(tb, 6, {"faults_c", 6, 30, true, false, 6000000}); }
QN_TEST(stream_faults_d) { run_stream(tb, 7, {"faults_d", 6, 30, true, false, 6000000}); }

// soft resets while a tail of commands runs, at the end of half of the segments
QN_TEST(stream_reset_a) {
  run_stream(tb, 10, {"reset_a", 6, 30, false, false, 6000000, true});
}
QN_TEST(stream_reset_b) { run_stream(tb, 11, {"reset_b", 6, 30, true, false, 6000000, true}); }

// a third more stores and reloads, most of them on beats used a few commands earlier
QN_TEST(stream_memory_a) {
  run_stream(tb, 12, {"memory_a", 6, 30, false, false, 6000000, false, true});
}
QN_TEST(stream_memory_b) {
  run_stream(tb, 13, {"memory_b", 6, 30, true, true, 6000000, true, true});
}

QN_TEST(stream_soak) { run_stream(tb, 8, {"soak", 60, 40, true, false, 80000000}); }
QN_TEST(stream_soak_step_errors) {
  run_stream(tb, 9, {"soak_step_errors", 60, 40, true, true, 80000000});
}
QN_TEST(stream_soak_reset) {
  run_stream(tb, 14, {"soak_reset", 60, 40, true, true, 80000000, true, true});
}

// Short cases taken from failing streams

namespace {

void run_case(Harness& tb, const std::vector<QnCmd>& body) {
  Stream stream(tb, tb.seed, {"case", 1, 0, true, true, 2000000});
  stream.run_case(body);
}

QnCmd commit_table_load(uint32_t where, uint64_t mem, Harness& tb, uint32_t grad, uint32_t copy) {
  step::write_table(tb, mem, {qn_table_entry(grad, kMasterBase, copy, 16, 0x3C23D70Au)});
  return qn_load(QN_FMT_RAW, where, mem, 1);
}

// The step must skip on the transfer error and record its cause, and the masters that the last
// audit stored must still be the ones loaded from memory.
void check_error_skip(Harness& tb, uint32_t cause) {
  uint32_t flags = tb.apb->read(QN_REG_H_FLAGS);
  uint32_t fault = QN_HF_SKIPPED | QN_SKIP_FAULT << QN_HF_CAUSE_SHIFT;
  tb.check((flags & fault) == fault, "H_FLAGS " + step::hex(flags) + " without the fault skip");
  tb.check(tb.apb->read(QN_REG_ERR_CAUSE) == cause, "ERR_CAUSE is not " + step::hex(cause));

  uint32_t slot = tb.apb->read(QN_REG_H_STEP) & ((1u << kRecordLog2) - 1);
  uint32_t recorded = tb.mem->read32(kRecords + 32ull * slot + 16);
  tb.check(recorded == cause, "record first-fault cause " + step::hex(recorded));

  for (uint64_t i = 0; i < 32ull * kMasterWords; i++) {
    uint8_t loaded, audited;
    tb.mem->read(kMasterMem + i, &loaded, 1);
    tb.mem->read(kAudit + 32ull * kSpadArena + i, &audited, 1);
    tb.check(loaded == audited, "master byte " + std::to_string(i) + " changed by a skipped step");
  }
}

}  // namespace

// The RELU and the STORE behind the failing load do not depend on it, so they may run before its
// completion. Their words are left unchecked, and the step must still skip.
QN_TEST(stream_case_load_error_in_step) {
  run_case(tb, {qn_step_begin(), qn_load(QN_FMT_BF16, 100, kPoisonLoad, 16),
                qn_relu({0, false}, {200, false}, 1, 1, 16), qn_store(300, kArena + 0x1000, 1),
                commit_table_load(310, kTables, tb, 1100, 320), qn_commit(310, 1)});
  check_error_skip(tb, QN_CAUSE_AXI_SLVERR);
}

// C starts 40 words above A. Output words 180 to 203 overlap no input, but they are computed from
// A words 140 to 163, which the first output words overwrite, so no output word is checked.
QN_TEST(stream_case_partial_overlap) {
  run_case(tb, {qn_add({100, false}, {300, false}, {140, false}, 1, 64, 16)});
}

// The opcode 0x05 outside a step sets the pending-fault flag, so the step starts faulted, and the
// malformed convolution inside it must still discard the RELU and the STORE behind it.
QN_TEST(stream_case_fault_in_pending_step) {
  run_case(tb, {qn_load(QN_FMT_BF16, 0, kSourceBf16, 4).set(QN_F_OP, 0x05), qn_step_begin(),
                qn_conv_fwd(0, 0, false, 0, 64, 512, 1, 1, 2, 8, 3),
                qn_relu({0, false}, {200, false}, 1, 1, 16), qn_store(300, kArena + 0x1000, 1),
                commit_table_load(310, kTables, tb, 1100, 320), qn_commit(310, 1)});
}

QN_TEST(stream_case_store_error_in_step) {
  run_case(tb, {qn_step_begin(), qn_store(100, kPoisonStore, 16),
                qn_relu({0, false}, {200, false}, 1, 1, 16), qn_store(300, kArena + 0x1000, 1),
                commit_table_load(310, kTables, tb, 1100, 320), qn_commit(310, 1)});
  check_error_skip(tb, QN_CAUSE_AXI_SLVERR);
}

// The load meets SLVERR on its first six beats and DECERR on the rest. Its bursts complete in any
// order, so either cause may be recorded, and the step must skip with the masters kept.
QN_TEST(stream_case_mixed_responses) {
  uint64_t straddle = kPoisonLoad + kPoisonBytes / 2 - 192;
  run_case(tb, {qn_step_begin(), qn_load(QN_FMT_BF16, 100, straddle, 14),
                commit_table_load(310, kTables, tb, 1100, 320), qn_commit(310, 1)});
  uint32_t cause = tb.apb->read(QN_REG_ERR_CAUSE);
  tb.check(cause == QN_CAUSE_AXI_SLVERR || cause == QN_CAUSE_AXI_DECERR,
           "ERR_CAUSE " + step::hex(cause) + " is neither SLVERR nor DECERR");
  check_error_skip(tb, cause);
}
