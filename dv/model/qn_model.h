// Quadrant-NPU transaction-level reference model
#ifndef QN_MODEL_H
#define QN_MODEL_H

#include <array>
#include <bitset>
#include <cstddef>
#include <cstdint>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "qn_regs.h"

namespace qn {

constexpr int kSpadWords = 8192;
constexpr int kDataWords = 6144;
constexpr int kWordBytes = 32;

using Word = std::array<uint8_t, kWordBytes>;

struct Operand;

// one scratchpad word produced by a command
struct Output {
  int addr;
  Word word;
  int format;
  bool known;
};

// 128-bit command, fields addressed as (lsb, width) like the QN_F_* macros
struct Command {
  std::array<uint8_t, 16> bytes{};

  uint64_t get(int lsb, int width) const;
  Command& set(int lsb, int width, uint64_t value);
};

enum class EventKind {
  Dispatched,   // command ran (index, opcode)
  Discarded,    // command dropped after a fault in its step
  Error,        // ERR_INDEX/ERR_CAUSE recorded, ERROR raised
  FetchHalt,    // ring fetch error, fetching halted at index
  StepBegin,    // step opened (step)
  StepSkipped,  // STEP_SKIPPED raised (step)
  StepDone,     // COMMIT finished (step, detail = H_FLAGS)
  SoftReset,
  Idle,
  Uncertain,    // screening or a result depended on unknown data
  Warning       // model limitation hit (text names it)
};

struct Event {
  EventKind kind;
  uint32_t index = 0;
  uint32_t opcode = 0;
  uint32_t cause = 0;
  uint32_t step = 0;
  uint32_t detail = 0;
  std::string text;
};

// sigmoid segment: applies for lower <= |x|, coeff[0] is the constant term
struct SigmoidSegment {
  float lower;
  float coeff[6];
};

// choices on points the specification leaves open
struct Options {
  bool pending_step_discards = false;  // commands of a step faulted by the pending flag are dropped
  bool table_skip_is_fault = true;    // a bad commit table also records ERR_CAUSE 0x0A
};

// reciprocal square root seed (index = 64 * (E mod 2) + top six fraction bits)
float rsqrt_seed(int index);

// gradient norm and clip factor from the sum of squares x and the CLIP register
struct NormClip {
  float norm;
  float clip;
};
NormClip norm_clip(float x, uint32_t clip_register);

class QnModel {
 public:
  explicit QnModel(int array_dim = 16, Options options = Options());

  void hard_reset();
  int array_dim() const { return array_dim_; }
  Options& options() { return options_; }

  // system memory, sparse, unwritten bytes are unknown
  void mem_write(uint64_t addr, const void* data, size_t len);
  void mem_read(uint64_t addr, void* data, size_t len) const;
  bool mem_known(uint64_t addr) const;
  void mem_forget(uint64_t addr, size_t len);

  // AXI error responses (resp 2 SLVERR, 3 DECERR), inclusive byte range
  void add_error_range(uint64_t lo, uint64_t hi, int resp, bool on_read, bool on_write);
  void clear_error_ranges();

  // APB, returns PSLVERR (PERF_* are not modelled: they read 0 with a known mask of 0)
  bool apb_write(uint32_t offset, uint32_t value);
  uint32_t apb_read(uint32_t offset, bool* slverr = nullptr);
  static bool apb_error(uint32_t offset);
  uint32_t reg_known_mask(uint32_t offset) const;
  bool irq() const { return (irq_status_ & irq_enable_) != 0; }

  // Runs ring commands one at a time in ring order while enabled and not halted, and returns
  // the number dispatched or discarded. APB writes never run commands by themselves.
  int run(int max_commands = -1);

  // ring helper: writes cmd at RING_HEAD and advances RING_HEAD
  void push_command(const Command& cmd);

  // A CTRL.ABORT that arrives while the next COMMIT to run is still undecided. It faults that
  // step, and ERR_INDEX is the command after the COMMIT.
  void abort_in_commit() { abort_in_commit_ = true; }

  // A soft reset whose drain spans APB writes. apb_write of CTRL.SOFT_RESET does both halves at
  // once. In between STATUS.SOFT_RESET reads 1 and writes of ENABLE, SOFT_RESET and RING_TAIL
  // are ignored.
  void begin_soft_reset();
  void end_soft_reset();

  // scratchpad
  const Word& spad_word(int addr) const { return spad_[addr]; }
  bool spad_known(int addr) const { return spad_known_[addr]; }
  void spad_write(int addr, const Word& word);
  void spad_forget(int addr, int count);

  // events
  const std::vector<Event>& events() const { return events_; }
  void clear_events() { events_.clear(); }

  // sigmoid coefficients
  void set_sigmoid_table(const std::vector<SigmoidSegment>& table) { sigmoid_ = table; }
  bool load_sigmoid_table(const std::string& path);
  bool has_sigmoid_table() const { return !sigmoid_.empty(); }
  float sigmoid(float x) const;

  // state that is not a register
  bool in_step() const { return in_step_; }
  bool discarding() const { return discarding_; }
  bool behind_error() const { return behind_error_; }
  int loss_exp() const { return exp_; }

 private:
  struct Page {
    std::array<uint8_t, 4096> data{};
    std::bitset<4096> known;
  };

  struct ErrorRange {
    uint64_t lo, hi;
    int resp;
    bool on_read, on_write;
  };

  // memory and AXI
  int axi_error(uint64_t addr, uint64_t len, bool write) const;
  void mem_set_byte(uint64_t addr, uint8_t value, bool known);

  // RING_HEAD is kept as written and compared modulo the ring size
  bool ring_empty() const { return ring_tail_ == (ring_head_ & ((1u << ring_log2_) - 1)); }

  // command flow
  void execute(uint32_t index, const Command& cmd);
  void run_behind_error(uint32_t index, const Command& cmd);
  int validate(const Command& cmd) const;
  void fault(uint32_t index, uint32_t cause);
  void raise(uint32_t cause_bit);
  void raise_skipped();
  void log(EventKind kind, uint32_t index, uint32_t opcode = 0, uint32_t cause = 0,
           uint32_t detail = 0, const std::string& text = "");

  // units
  void run_dma(uint32_t index, const Command& cmd);
  void run_conv(uint32_t index, const Command& cmd);
  void run_fc(uint32_t index, const Command& cmd);
  void run_vector(uint32_t index, const Command& cmd);
  void step_begin(uint32_t index);
  void commit(uint32_t index, const Command& cmd);

  // scratchpad write with screening
  void store_outputs(uint32_t index, const std::vector<Operand>& operands,
                     const std::vector<Output>& outputs, bool gradient,
                     bool accumulate = false);
  void screen(const Word& word, int format, bool gradient);

  int array_dim_;
  Options options_;

  std::unordered_map<uint64_t, std::unique_ptr<Page>> memory_;
  std::vector<ErrorRange> error_ranges_;

  std::vector<Word> spad_;
  std::vector<bool> spad_known_;

  std::vector<SigmoidSegment> sigmoid_;
  std::vector<Event> events_;

  // registers
  bool enable_ = false;
  uint64_t ring_base_ = 0;
  uint32_t ring_log2_ = QN_RING_LOG2_RESET;
  uint32_t ring_head_ = 0;
  uint32_t ring_tail_ = 0;
  uint32_t err_index_ = 0;
  uint32_t err_cause_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  int exp_ = QN_LS_EXP_RESET;
  bool exp_held_ = false;
  int exp_written_ = 0;
  int ls_min_reg_ = QN_LS_MIN_RESET;
  int ls_max_reg_ = QN_LS_MAX_RESET;
  uint32_t ls_interval_reg_ = QN_LS_INTERVAL_RESET;
  int ls_min_ = QN_LS_MIN_RESET;
  int ls_max_ = QN_LS_MAX_RESET;
  uint32_t ls_interval_ = QN_LS_INTERVAL_RESET;
  uint32_t ls_clean_ = 0;
  uint32_t clip_ = QN_CLIP_RESET;
  uint64_t rec_base_ = 0;
  uint32_t rec_log2_ = 0;
  uint32_t step_count_ = 0;
  uint32_t skip_step_ = 0;
  uint32_t h_step_ = 0;
  uint32_t h_norm_ = 0;
  uint32_t h_nonfinite_ = 0;
  uint32_t h_flags_ = 0;
  std::array<uint32_t, 4> h_known_{0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu};
  bool halted_ = false;
  bool pending_ = false;
  bool soft_reset_ = false;
  bool abort_in_commit_ = false;
  bool err_order_known_ = true;

  // open step
  bool in_step_ = false;
  bool discarding_ = false;
  int step_exp_ = 0;
  uint32_t nonfinite_count_ = 0;
  bool overflow_flag_ = false;
  bool fault_flag_ = false;
  bool pending_flag_ = false;
  bool skipped_raised_ = false;
  uint32_t first_fault_cause_ = 0;
  bool first_fault_known_ = true;
  bool step_uncertain_ = false;

  // An error completion in the step leaves every later command up to the COMMIT free to have
  // run or not.
  bool behind_error_ = false;
};

}  // namespace qn

#endif
