// Registers, ring, validation and fault handling
#include "qn_model.h"

#include <algorithm>
#include <cstring>

#include "qn_model_cmd.h"

namespace qn {

uint64_t Command::get(int lsb, int width) const {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((bytes[bit / 8] >> (bit % 8)) & 1u) << i;
  }
  return value;
}

Command& Command::set(int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint8_t mask = static_cast<uint8_t>(1u << (bit % 8));
    if ((value >> i) & 1u)
      bytes[bit / 8] |= mask;
    else
      bytes[bit / 8] &= static_cast<uint8_t>(~mask);
  }
  return *this;
}

QnModel::QnModel(int array_dim, Options options)
    : array_dim_(array_dim), options_(options), spad_(kSpadWords), spad_known_(kSpadWords, false) {
  hard_reset();
#ifdef QN_SIGMOID_TABLE
  load_sigmoid_table(QN_SIGMOID_TABLE);
#endif
}

void QnModel::hard_reset() {
  spad_.assign(kSpadWords, Word{});
  spad_known_.assign(kSpadWords, false);

  enable_ = false;
  ring_base_ = 0;
  ring_log2_ = QN_RING_LOG2_RESET;
  ring_head_ = 0;
  ring_tail_ = 0;
  err_index_ = 0;
  err_cause_ = 0;
  irq_status_ = 0;
  irq_enable_ = 0;
  exp_ = QN_LS_EXP_RESET;
  exp_held_ = false;
  exp_written_ = 0;
  ls_min_reg_ = ls_min_ = QN_LS_MIN_RESET;
  ls_max_reg_ = ls_max_ = QN_LS_MAX_RESET;
  ls_interval_reg_ = ls_interval_ = QN_LS_INTERVAL_RESET;
  ls_clean_ = 0;
  clip_ = QN_CLIP_RESET;
  rec_base_ = 0;
  rec_log2_ = 0;
  step_count_ = 0;
  skip_step_ = 0;
  h_step_ = h_norm_ = h_nonfinite_ = h_flags_ = 0;
  h_known_.fill(0xFFFFFFFFu);
  halted_ = false;
  pending_ = false;
  soft_reset_ = false;
  abort_in_commit_ = false;
  err_order_known_ = true;

  in_step_ = false;
  discarding_ = false;
  step_exp_ = 0;
  nonfinite_count_ = 0;
  overflow_flag_ = fault_flag_ = pending_flag_ = skipped_raised_ = false;
  first_fault_cause_ = 0;
  first_fault_known_ = true;
  step_uncertain_ = false;
  behind_error_ = false;
}

// system memory

void QnModel::mem_set_byte(uint64_t addr, uint8_t value, bool known) {
  auto& page = memory_[addr >> 12];
  if (!page) page = std::make_unique<Page>();
  page->data[addr & 0xFFF] = value;
  page->known[addr & 0xFFF] = known;
}

void QnModel::mem_write(uint64_t addr, const void* data, size_t len) {
  const uint8_t* source = static_cast<const uint8_t*>(data);
  for (size_t i = 0; i < len; i++) mem_set_byte(addr + i, source[i], true);
}

void QnModel::mem_read(uint64_t addr, void* data, size_t len) const {
  uint8_t* dest = static_cast<uint8_t*>(data);
  for (size_t i = 0; i < len; i++) {
    auto it = memory_.find((addr + i) >> 12);
    dest[i] = it == memory_.end() ? 0 : it->second->data[(addr + i) & 0xFFF];
  }
}

bool QnModel::mem_known(uint64_t addr) const {
  auto it = memory_.find(addr >> 12);
  return it != memory_.end() && it->second->known[addr & 0xFFF];
}

void QnModel::mem_forget(uint64_t addr, size_t len) {
  for (size_t i = 0; i < len; i++) {
    auto it = memory_.find((addr + i) >> 12);
    if (it != memory_.end()) it->second->known[(addr + i) & 0xFFF] = false;
  }
}

void QnModel::add_error_range(uint64_t lo, uint64_t hi, int resp, bool on_read, bool on_write) {
  error_ranges_.push_back({lo, hi, resp, on_read, on_write});
}

void QnModel::clear_error_ranges() { error_ranges_.clear(); }

int QnModel::axi_error(uint64_t addr, uint64_t len, bool write) const {
  for (const auto& range : error_ranges_) {
    if (write ? !range.on_write : !range.on_read) continue;
    if (addr <= range.hi && addr + len - 1 >= range.lo) return range.resp;
  }
  return 0;
}

// scratchpad debug access

void QnModel::spad_write(int addr, const Word& word) {
  spad_[addr] = word;
  spad_known_[addr] = true;
}

void QnModel::spad_forget(int addr, int count) {
  for (int i = addr; i < addr + count && i < kSpadWords; i++) spad_known_[i] = false;
}

// events and interrupts

void QnModel::log(EventKind kind, uint32_t index, uint32_t opcode, uint32_t cause, uint32_t detail,
                  const std::string& text) {
  Event event;
  event.kind = kind;
  event.index = index;
  event.opcode = opcode;
  event.cause = cause;
  event.step = step_count_;
  event.detail = detail;
  event.text = text;
  events_.push_back(event);
}

void QnModel::raise(uint32_t cause_bit) { irq_status_ |= cause_bit; }

void QnModel::raise_skipped() {
  if (!in_step_ || skipped_raised_) return;
  skipped_raised_ = true;
  skip_step_ = step_count_;
  raise(QN_IRQ_STEP_SKIPPED);
  log(EventKind::StepSkipped, 0);
}

void QnModel::fault(uint32_t index, uint32_t cause) {
  // a fault behind an error completion may reach the registers before it
  err_order_known_ = !behind_error_;
  if (behind_error_) first_fault_known_ = false;
  err_index_ = index;
  err_cause_ = cause;
  raise(QN_IRQ_ERROR);
  log(EventKind::Error, index, 0, cause);

  if (in_step_) {
    fault_flag_ = true;
    if (first_fault_cause_ == 0) first_fault_cause_ = cause;
    discarding_ = true;
    raise_skipped();
  } else {
    pending_ = true;
  }
}

// APB

bool QnModel::apb_error(uint32_t offset) {
  offset &= 0xFFF;
  if (offset & 3u) return true;
  switch (offset) {
    case QN_REG_ID:
    case QN_REG_CTRL:
    case QN_REG_STATUS:
    case QN_REG_RING_BASE_LO:
    case QN_REG_RING_BASE_HI:
    case QN_REG_RING_LOG2:
    case QN_REG_RING_HEAD:
    case QN_REG_RING_TAIL:
    case QN_REG_ERR_INDEX:
    case QN_REG_ERR_CAUSE:
    case QN_REG_IRQ_STATUS:
    case QN_REG_IRQ_ENABLE:
      return false;
    default:
      break;
  }
  if (offset >= QN_REG_LS_EXP && offset <= QN_REG_SKIP_STEP) return false;
  if (offset >= QN_REG_H_STEP && offset <= QN_REG_PERF_MAC_HI) return false;
  return true;
}

bool QnModel::apb_write(uint32_t offset, uint32_t value) {
  offset &= 0xFFF;
  if (apb_error(offset)) return true;
  uint32_t ring_mask = (1u << ring_log2_) - 1;

  switch (offset) {
    case QN_REG_CTRL:
      if (!soft_reset_) enable_ = (value & QN_CTRL_ENABLE) != 0;
      if (value & QN_CTRL_ABORT) fault(ring_tail_, QN_CAUSE_ABORT);
      if ((value & QN_CTRL_SOFT_RESET) && !soft_reset_) {
        begin_soft_reset();
        end_soft_reset();
      }
      if (value & QN_CTRL_HALT_CLEAR) halted_ = false;
      if (value & QN_CTRL_PEND_CLEAR) pending_ = false;
      break;
    case QN_REG_RING_BASE_LO:
      ring_base_ = (ring_base_ & ~0xFFFFFFFFull) | (value & 0xFFFFFF00u);
      break;
    case QN_REG_RING_BASE_HI:
      ring_base_ = (ring_base_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(value & 0xFFu) << 32);
      break;
    case QN_REG_RING_LOG2:
      if ((value & 0x1Fu) >= 4 && (value & 0x1Fu) <= 16) {
        ring_log2_ = value & 0x1Fu;
        ring_tail_ &= (1u << ring_log2_) - 1;
      }
      break;
    case QN_REG_RING_HEAD:
      ring_head_ = value & 0xFFFFu;
      break;
    case QN_REG_RING_TAIL:
      if (!enable_ && !soft_reset_) ring_tail_ = value & 0xFFFFu & ring_mask;
      break;
    case QN_REG_IRQ_STATUS:
      irq_status_ &= ~value;
      break;
    case QN_REG_IRQ_ENABLE:
      irq_enable_ = value & 0x3Fu;
      break;
    case QN_REG_LS_EXP:
      exp_written_ = static_cast<int8_t>(value & 0xFFu);
      exp_held_ = true;
      break;
    case QN_REG_LS_MIN:
      ls_min_reg_ = static_cast<int8_t>(value & 0xFFu);
      break;
    case QN_REG_LS_MAX:
      ls_max_reg_ = static_cast<int8_t>(value & 0xFFu);
      break;
    case QN_REG_LS_INTERVAL:
      ls_interval_reg_ = value & 0xFFFFu;
      break;
    case QN_REG_CLIP:
      clip_ = value;
      break;
    case QN_REG_REC_BASE_LO:
      rec_base_ = (rec_base_ & ~0xFFFFFFFFull) | (value & 0xFFFFFFE0u);
      break;
    case QN_REG_REC_BASE_HI:
      rec_base_ = (rec_base_ & 0xFFFFFFFFull) | (static_cast<uint64_t>(value & 0xFFu) << 32);
      break;
    case QN_REG_REC_LOG2:
      if ((value & 0xFu) <= 12) rec_log2_ = value & 0xFu;
      break;
    default:
      break;
  }
  return false;
}

// The model has nothing in flight, so the drain is empty and RING_TAIL stays where the caller
// left the model.
void QnModel::begin_soft_reset() {
  soft_reset_ = true;
  enable_ = false;
}

void QnModel::end_soft_reset() {
  if (in_step_) {
    pending_ = true;
    in_step_ = false;
    discarding_ = false;
    behind_error_ = false;
  }
  halted_ = false;
  soft_reset_ = false;
  raise(QN_IRQ_SOFT_RESET);
  log(EventKind::SoftReset, ring_tail_);
}

uint32_t QnModel::apb_read(uint32_t offset, bool* slverr) {
  offset &= 0xFFF;
  bool error = apb_error(offset);
  if (slverr) *slverr = error;
  if (error) return 0;

  switch (offset) {
    case QN_REG_ID:
      return QN_ID_VALUE;
    case QN_REG_CTRL:
      return enable_ ? QN_CTRL_ENABLE : 0;
    case QN_REG_STATUS: {
      uint32_t status = 0;
      if (enable_ && !halted_ && !ring_empty()) status |= QN_STAT_BUSY;
      if (in_step_) status |= QN_STAT_IN_STEP;
      if (halted_) status |= QN_STAT_HALTED;
      if (soft_reset_) status |= QN_STAT_SOFT_RESET;
      if (pending_) status |= QN_STAT_PENDING;
      if (in_step_ && (nonfinite_count_ || overflow_flag_ || fault_flag_ || pending_flag_))
        status |= QN_STAT_STEP_FAULTED;
      return status;
    }
    case QN_REG_RING_BASE_LO:
      return static_cast<uint32_t>(ring_base_) & 0xFFFFFF00u;
    case QN_REG_RING_BASE_HI:
      return static_cast<uint32_t>(ring_base_ >> 32) & 0xFFu;
    case QN_REG_RING_LOG2:
      return ring_log2_;
    case QN_REG_RING_HEAD:
      return ring_head_;
    case QN_REG_RING_TAIL:
      return ring_tail_;
    case QN_REG_ERR_INDEX:
      return err_index_;
    case QN_REG_ERR_CAUSE:
      return err_cause_;
    case QN_REG_IRQ_STATUS:
      return irq_status_;
    case QN_REG_IRQ_ENABLE:
      return irq_enable_;
    case QN_REG_LS_EXP:
      return static_cast<uint32_t>(exp_) & 0xFFu;
    case QN_REG_LS_MIN:
      return static_cast<uint32_t>(ls_min_reg_) & 0xFFu;
    case QN_REG_LS_MAX:
      return static_cast<uint32_t>(ls_max_reg_) & 0xFFu;
    case QN_REG_LS_INTERVAL:
      return ls_interval_reg_;
    case QN_REG_LS_CLEAN:
      return ls_clean_;
    case QN_REG_CLIP:
      return clip_;
    case QN_REG_REC_BASE_LO:
      return static_cast<uint32_t>(rec_base_) & 0xFFFFFFE0u;
    case QN_REG_REC_BASE_HI:
      return static_cast<uint32_t>(rec_base_ >> 32) & 0xFFu;
    case QN_REG_REC_LOG2:
      return rec_log2_;
    case QN_REG_STEP_COUNT:
      return step_count_;
    case QN_REG_SKIP_STEP:
      return skip_step_;
    case QN_REG_H_STEP:
      return h_step_;
    case QN_REG_H_NORM:
      return h_norm_;
    case QN_REG_H_NONFINITE:
      return h_nonfinite_;
    case QN_REG_H_FLAGS:
      return h_flags_;
    default:
      return 0;
  }
}

uint32_t QnModel::reg_known_mask(uint32_t offset) const {
  offset &= 0xFFF;
  if (offset >= QN_REG_PERF_CYC_LO && offset <= QN_REG_PERF_MAC_HI) return 0;
  if (offset >= QN_REG_H_STEP && offset <= QN_REG_H_FLAGS) return h_known_[(offset - QN_REG_H_STEP) / 4];
  if ((offset == QN_REG_ERR_INDEX || offset == QN_REG_ERR_CAUSE) && !err_order_known_) return 0;
  return 0xFFFFFFFFu;
}

// ring

void QnModel::push_command(const Command& cmd) {
  uint32_t mask = (1u << ring_log2_) - 1;
  mem_write(ring_base_ + 16ull * (ring_head_ & mask), cmd.bytes.data(), 16);
  apb_write(QN_REG_RING_HEAD, (ring_head_ + 1) & mask);
}

int QnModel::run(int max_commands) {
  int done = 0;
  bool worked = false;

  while (enable_ && !halted_ && !ring_empty()) {
    if (max_commands >= 0 && done >= max_commands) return done;
    uint32_t mask = (1u << ring_log2_) - 1;
    uint32_t index = ring_tail_;
    uint64_t addr = ring_base_ + 16ull * (index & mask);
    worked = true;

    // fetch error loses this command and every later one
    int resp = axi_error(addr & ~31ull, 32, false);
    if (resp) {
      halted_ = true;
      raise(QN_IRQ_FETCH_HALT);
      log(EventKind::FetchHalt, index);
      fault(index, resp == 3 ? QN_CAUSE_FETCH_DECERR : QN_CAUSE_FETCH_SLVERR);
      break;
    }

    Command cmd;
    mem_read(addr, cmd.bytes.data(), 16);
    for (int i = 0; i < 16; i++) {
      if (!mem_known(addr + i)) {
        log(EventKind::Warning, index, 0, 0, 0, "ring command bytes unknown");
        break;
      }
    }
    ring_tail_ = (ring_tail_ + 1) & mask;
    execute(index, cmd);
    done++;
  }

  if (worked) {
    raise(QN_IRQ_IDLE);
    log(EventKind::Idle, ring_tail_);
  }
  return done;
}

// validation

static bool known_opcode(uint32_t op) {
  return op <= QN_OP_STORE_CVT || (op >= QN_OP_CONV_FWD && op <= QN_OP_CONV_WGRAD) ||
         (op >= QN_OP_FC_FWD && op <= QN_OP_OUTER) || (op >= QN_OP_BIAS_ADD && op <= QN_OP_ADD) ||
         op == QN_OP_STEP_BEGIN || op == QN_OP_COMMIT;
}

static bool dma_opcode(uint32_t op) { return op >= QN_OP_LOAD && op <= QN_OP_STORE_CVT; }
static bool conv_opcode(uint32_t op) { return op >= QN_OP_CONV_FWD && op <= QN_OP_CONV_WGRAD; }
static bool fc_opcode(uint32_t op) { return op >= QN_OP_FC_FWD && op <= QN_OP_OUTER; }
static bool vec_opcode(uint32_t op) { return op >= QN_OP_BIAS_ADD && op <= QN_OP_ADD; }

std::vector<Operand> command_operands(const Command& cmd) {
  std::vector<Operand> list;
  int op = static_cast<int>(cmd.get(QN_F_OP));

  if (conv_opcode(op)) {
    ConvFields f(cmd);
    int oh = std::max(f.oh, 0);
    int ow = std::max(f.ow, 0);
    int in_channels = op == QN_OP_CONV_BWD ? f.cout : f.cin;
    list.push_back(operand(f.a, in_channels * f.h * ceil_div(f.w, 16), false, false));
    if (op == QN_OP_CONV_WGRAD) {
      list.push_back(operand(f.b, f.cout * oh * ceil_div(ow, 16), false, false));
      list.push_back(operand(f.c, 2 * f.kernel_words(), true, true));
    } else {
      int out_channels = op == QN_OP_CONV_BWD ? f.cin : f.cout;
      list.push_back(operand(f.b, f.kernel_words(), false, false));
      list.push_back(operand(f.c, out_channels * oh * ceil_div(ow, lanes(f.fp32)), true, f.fp32));
    }
  } else if (fc_opcode(op)) {
    FcFields f(cmd);
    if (op == QN_OP_FC_FWD) {
      list.push_back(operand(f.a, f.out * ceil_div(f.in, 16), false, false));
      list.push_back(operand(f.b, f.img * ceil_div(f.in, 16), false, false));
      list.push_back(operand(f.c, f.img * ceil_div(f.out, lanes(f.fp32)), true, f.fp32));
    } else if (op == QN_OP_FC_BWD) {
      list.push_back(operand(f.a, f.out * ceil_div(f.in, 16), false, false));
      list.push_back(operand(f.b, f.img * ceil_div(f.out, 16), false, false));
      list.push_back(operand(f.c, f.img * ceil_div(f.in, lanes(f.fp32)), true, f.fp32));
    } else {
      list.push_back(operand(f.a, f.img * ceil_div(f.out, 16), false, false));
      list.push_back(operand(f.b, f.img * ceil_div(f.in, 16), false, false));
      list.push_back(operand(f.c, f.out * ceil_div(f.in, 8), true, true));
    }
  } else if (vec_opcode(op)) {
    VecFields f(cmd);
    MapShape full_a{f.a, f.ch, f.h, f.w, f.a_fp32};
    MapShape full_b{f.b, f.ch, f.h, f.w, f.b_fp32};
    MapShape full_c{f.c, f.ch, f.h, f.w, f.c_fp32};
    MapShape pool_a{f.a, f.ch, f.h / 2, f.w / 2, f.a_fp32};
    MapShape pool_c{f.c, f.ch, f.h / 2, f.w / 2, f.c_fp32};
    MapShape mask_b{f.b, f.ch, f.h / 2, f.w / 2, false};
    int vector_b = ceil_div(f.ch, lanes(f.b_fp32));
    int vector_c = ceil_div(f.ch, lanes(f.c_fp32));

    switch (op) {
      case QN_OP_BIAS_ADD:
        list.push_back(operand(f.a, full_a.words(), false, f.a_fp32, true));
        list.push_back(operand(f.b, vector_b, false, f.b_fp32));
        list.push_back(operand(f.c, full_c.words(), true, f.c_fp32, true));
        break;
      case QN_OP_BIAS_GRAD:
        list.push_back(operand(f.a, full_a.words(), false, f.a_fp32));
        list.push_back(operand(f.b, vector_b, false, f.b_fp32, true));
        list.push_back(operand(f.c, vector_c, true, f.c_fp32, true));
        break;
      case QN_OP_RELU:
      case QN_OP_SIGMOID:
      case QN_OP_SCALE:
      case QN_OP_CVT:
        list.push_back(operand(f.a, full_a.words(), false, f.a_fp32, true));
        list.push_back(operand(f.c, full_c.words(), true, f.c_fp32, true));
        break;
      case QN_OP_MAXPOOL:
        list.push_back(operand(f.a, full_a.words(), false, f.a_fp32));
        list.push_back(operand(f.b, mask_b.words(), true, false));
        list.push_back(operand(f.c, pool_c.words(), true, f.c_fp32));
        break;
      case QN_OP_MAXPOOL_BWD:
        list.push_back(operand(f.a, pool_a.words(), false, f.a_fp32));
        list.push_back(operand(f.b, mask_b.words(), false, false));
        list.push_back(operand(f.c, full_c.words(), true, f.c_fp32));
        break;
      case QN_OP_AVGPOOL:
        list.push_back(operand(f.a, full_a.words(), false, f.a_fp32));
        list.push_back(operand(f.c, pool_c.words(), true, f.c_fp32));
        break;
      case QN_OP_AVGPOOL_BWD:
        list.push_back(operand(f.a, pool_a.words(), false, f.a_fp32));
        list.push_back(operand(f.c, full_c.words(), true, f.c_fp32));
        break;
      default:
        list.push_back(operand(f.a, full_a.words(), false, f.a_fp32, true));
        list.push_back(operand(f.b, full_b.words(), false, f.b_fp32, true));
        list.push_back(operand(f.c, full_c.words(), true, f.c_fp32, true));
        break;
    }
  } else if (op == QN_OP_COMMIT) {
    int table = static_cast<int>(cmd.get(QN_F_COMMIT_TABLE));
    int entries = static_cast<int>(cmd.get(QN_F_COMMIT_COUNT)) + 1;
    list.push_back(operand(table, entries, false, false));
  }
  return list;
}

int QnModel::validate(const Command& cmd) const {
  int op = static_cast<int>(cmd.get(QN_F_OP));
  if (!known_opcode(op)) return QN_CAUSE_OPCODE;
  std::vector<int> causes;

  if (dma_opcode(op)) {
    DmaFields f(cmd);
    bool master = f.spad >= kDataWords;
    int region_last = master ? kSpadWords - 1 : kDataWords - 1;
    if (f.spad_last() > region_last) causes.push_back(QN_CAUSE_SPAD_EXTENT);
    if (f.mem_last() > (1ull << 40) - 1) causes.push_back(QN_CAUSE_MEM_EXTENT);
    if (f.cvt && ((f.mem & 1u) || (f.mstr1 & 1u) || (f.mstr2 & 1u)))
      causes.push_back(QN_CAUSE_ALIGN);
    if (f.load && master && in_step_) causes.push_back(QN_CAUSE_MASTER_WRITE);
    if (f.load) {
      if (f.fmt == 3) causes.push_back(QN_CAUSE_FIELD);
      if (op == QN_OP_LOAD_CVT && f.fmt != QN_FMT_BF16) causes.push_back(QN_CAUSE_FIELD);
      if (master && (f.fmt != QN_FMT_FP32 || op == QN_OP_LOAD_CVT))
        causes.push_back(QN_CAUSE_FIELD);
    }
  } else {
    for (const auto& operand : command_operands(cmd)) {
      if (operand.last > kDataWords - 1) causes.push_back(QN_CAUSE_SPAD_EXTENT);
    }
  }

  if (conv_opcode(op)) {
    ConvFields f(cmd);
    if (f.k > f.h + f.pt + f.pb || f.k > f.w + f.pl + f.pr) causes.push_back(QN_CAUSE_KERNEL);
    if (f.pad > f.k - 1) causes.push_back(QN_CAUSE_FIELD);
    if (f.oh > 64 || f.ow > 64) causes.push_back(QN_CAUSE_FIELD);
  }

  if (fc_opcode(op)) {
    FcFields f(cmd);
    if (op == QN_OP_FC_BWD && f.out > 16) causes.push_back(QN_CAUSE_FIELD);
    if (f.acc && !f.fp32) causes.push_back(QN_CAUSE_FIELD);
  }

  if (vec_opcode(op)) {
    VecFields f(cmd);
    if (f.pooling() && (f.h % 2 || f.w % 2)) causes.push_back(QN_CAUSE_FIELD);
  }

  if (op == QN_OP_STEP_BEGIN && in_step_) causes.push_back(QN_CAUSE_STEP_NESTED);
  if (op == QN_OP_COMMIT && !in_step_) causes.push_back(QN_CAUSE_COMMIT_NOSTEP);

  if (causes.empty()) return 0;
  return *std::min_element(causes.begin(), causes.end());
}

// dispatch

void QnModel::execute(uint32_t index, const Command& cmd) {
  int op = static_cast<int>(cmd.get(QN_F_OP));

  if (discarding_) {
    if (behind_error_ && op != QN_OP_COMMIT) run_behind_error(index, cmd);
    log(EventKind::Discarded, index, op);
    if (op == QN_OP_COMMIT) commit(index, cmd);
    return;
  }

  int cause = validate(cmd);
  if (cause) {
    fault(index, cause);
    log(EventKind::Discarded, index, op, cause);
    if (op == QN_OP_COMMIT && in_step_) commit(index, cmd);
    return;
  }

  log(EventKind::Dispatched, index, op);
  if (dma_opcode(op))
    run_dma(index, cmd);
  else if (conv_opcode(op))
    run_conv(index, cmd);
  else if (fc_opcode(op))
    run_fc(index, cmd);
  else if (vec_opcode(op))
    run_vector(index, cmd);
  else if (op == QN_OP_STEP_BEGIN)
    step_begin(index);
  else if (op == QN_OP_COMMIT)
    commit(index, cmd);
}

// The engine may have dispatched this command before the error response arrived. Whatever it
// writes becomes unknown, and a fault it would raise may be recorded ahead of the error.
void QnModel::run_behind_error(uint32_t index, const Command& cmd) {
  int op = static_cast<int>(cmd.get(QN_F_OP));
  if (validate(cmd)) {
    err_order_known_ = false;
    first_fault_known_ = false;
    return;
  }

  bool wrote = false;
  if (dma_opcode(op)) {
    DmaFields f(cmd);
    int span = f.beat_span();
    f.for_each_beat([&](int addr, uint64_t beat) {
      if (axi_error(beat, span, !f.load)) {
        err_order_known_ = false;
        first_fault_known_ = false;
      }
      if (f.load) {
        spad_known_[addr] = false;
        wrote = true;
      } else {
        mem_forget(beat, span);
      }
    });
  } else {
    for (const auto& operand : command_operands(cmd)) {
      if (!operand.output) continue;
      spad_forget(operand.first, operand.last - operand.first + 1);
      wrote = true;
    }
  }

  // what it wrote was screened or not
  if (wrote) step_uncertain_ = true;
  log(EventKind::Uncertain, index, op, 0, 0, "may have run behind an error completion");
}

void QnModel::step_begin(uint32_t index) {
  nonfinite_count_ = 0;
  overflow_flag_ = false;
  fault_flag_ = false;
  pending_flag_ = false;
  skipped_raised_ = false;
  first_fault_cause_ = 0;
  first_fault_known_ = true;
  step_uncertain_ = false;

  if (exp_held_) exp_ = std::max<int>(exp_written_, -126);
  exp_held_ = false;
  ls_min_ = ls_min_reg_;
  ls_max_ = ls_max_reg_;
  ls_interval_ = ls_interval_reg_;
  step_exp_ = exp_;
  step_count_++;
  in_step_ = true;
  log(EventKind::StepBegin, index);

  if (pending_) {
    pending_flag_ = true;
    if (options_.pending_step_discards) discarding_ = true;
    raise_skipped();
  }
}

// outputs of compute commands

void QnModel::screen(const Word& word, int format, bool gradient) {
  if (!in_step_ || format == QN_FMT_RAW) return;
  int limit = 56 + step_exp_;

  if (format == QN_FMT_BF16) {
    for (int lane = 0; lane < 16; lane++) {
      uint16_t raw = get16(word, lane);
      if (nonfinite16(raw))
        nonfinite_count_++;
      else if (gradient && exponent16(raw) >= limit)
        overflow_flag_ = true;
    }
  } else {
    for (int lane = 0; lane < 8; lane++) {
      uint32_t raw = get32(word, lane);
      if (nonfinite32(raw))
        nonfinite_count_++;
      else if (gradient && exponent32(raw) >= limit)
        overflow_flag_ = true;
    }
  }
  if (nonfinite_count_ || overflow_flag_) raise_skipped();
}

void QnModel::store_outputs(uint32_t index, const std::vector<Operand>& operands,
                            const std::vector<Output>& outputs, bool gradient, bool accumulate) {
  // a result built from unknown words is unknown
  bool inputs_known = true;
  for (const auto& op : operands) {
    if (op.output) continue;
    for (int w = op.first; w <= op.last && inputs_known; w++) inputs_known = spad_known_[w];
  }

  // overlap other than an exact in-place map leaves the shared words unspecified
  std::vector<bool> clobbered(kSpadWords, false);
  for (size_t i = 0; i < operands.size(); i++) {
    if (!operands[i].output) continue;
    for (size_t j = 0; j < operands.size(); j++) {
      if (i == j) continue;
      const Operand& out = operands[i];
      const Operand& other = operands[j];
      if (out.last < other.first || other.last < out.first) continue;
      bool exact = !other.output && out.map && other.map && out.first == other.first &&
                   out.last == other.last && out.fp32 == other.fp32;
      if (exact) continue;
      for (int w = std::max(out.first, other.first); w <= std::min(out.last, other.last); w++)
        clobbered[w] = true;
    }
  }

  bool uncertain = false;
  // an accumulating command adds to the word it replaces
  for (const auto& out : outputs) {
    bool prior_known = !accumulate || spad_known_[out.addr];
    if (!inputs_known || !out.known || !prior_known || clobbered[out.addr]) {
      spad_known_[out.addr] = false;
      uncertain = true;
      continue;
    }
    spad_[out.addr] = out.word;
    spad_known_[out.addr] = true;
    screen(out.word, out.format, gradient);
  }

  if (uncertain) {
    if (in_step_) step_uncertain_ = true;
    log(EventKind::Uncertain, index);
  }
}

}  // namespace qn
