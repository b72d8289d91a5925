// COMMIT: table check, gradient norm, clip and master update
#include <algorithm>
#include <cmath>

#include "qn_model.h"
#include "qn_model_cmd.h"

namespace qn {

float rsqrt_seed(int index) {
  int parity = index / 64;
  int fraction = index % 64;
  long double v = (1.0L + (fraction + 0.5L) / 64.0L) * (parity ? 2.0L : 1.0L);
  return static_cast<float>(1.0L / std::sqrt(v));
}

NormClip norm_clip(float x, uint32_t clip_register) {
  NormClip out{0.0f, 1.0f};
  if (bits(x) == 0) return out;

  // subnormal sums are scaled into the normal range and back
  bool scaled = (bits(x) & 0x7F800000u) == 0;
  float xs = scaled ? fmul(x, pow2f(64)) : x;
  int e = static_cast<int>((bits(xs) >> 23) & 0xFFu) - 127;
  int parity = ((e % 2) + 2) % 2;
  int fraction = static_cast<int>((bits(xs) >> 17) & 0x3Fu);
  float r = fmul(rsqrt_seed(parity * 64 + fraction), pow2f(-(e - parity) / 2));

  float h = fmul(0.5f, xs);
  for (int i = 0; i < 3; i++) {
    float t = fmul(r, r);
    t = fmul(t, h);
    t = fsub(1.5f, t);
    r = fmul(r, t);
  }
  if (scaled) r = fmul(r, pow2f(32));

  out.norm = fmul(x, r);
  float q = fmul(from_bits(clip_register), r);
  out.clip = q < 1.0f ? q : 1.0f;
  return out;
}

void QnModel::commit(uint32_t index, const Command& cmd) {
  uint32_t causes = 0;
  float norm = 0.0f;
  bool uncertain = false;
  bool aborted = abort_in_commit_;
  abort_in_commit_ = false;

  // step 1: flags raised earlier in the step
  if (nonfinite_count_) causes |= QN_SKIP_NONFINITE;
  if (overflow_flag_) causes |= QN_SKIP_OVERFLOW;
  if (fault_flag_) causes |= QN_SKIP_FAULT;
  if (pending_flag_) causes |= QN_SKIP_PENDING;

  struct Entry {
    int grad, master, copy, count;
    float eta;
  };
  std::vector<Entry> entries;

  // step 2: table check
  if (!causes) {
    int table = static_cast<int>(cmd.get(QN_F_COMMIT_TABLE));
    int count = static_cast<int>(cmd.get(QN_F_COMMIT_COUNT)) + 1;
    bool bad = false;
    for (int i = 0; i < count; i++) {
      const Word& word = spad_[table + i];
      if (!spad_known_[table + i]) uncertain = true;
      Entry entry;
      entry.grad = static_cast<int>(word_bits(word, QN_F_TAB_GRAD));
      entry.master = static_cast<int>(word_bits(word, QN_F_TAB_MASTER));
      entry.copy = static_cast<int>(word_bits(word, QN_F_TAB_COPY));
      entry.count = static_cast<int>(word_bits(word, QN_F_TAB_COUNT));
      entry.eta = from_bits(static_cast<uint32_t>(word_bits(word, QN_F_TAB_ETA)));
      entries.push_back(entry);

      if (entry.count == 0 || entry.count % 16 || entry.count > 16384 || !std::isfinite(entry.eta)) {
        bad = true;
        continue;
      }
      if (entry.grad + entry.count / 8 > kDataWords) bad = true;
      if (entry.master < kDataWords || entry.master + entry.count / 8 > kSpadWords) bad = true;
      if (entry.copy + entry.count / 16 > kDataWords) bad = true;
    }
    if (bad) {
      causes |= QN_SKIP_TABLE;
      raise_skipped();
      if (options_.table_skip_is_fault) {
        err_index_ = index;
        err_cause_ = QN_CAUSE_COMMIT_TABLE;
        raise(QN_IRQ_ERROR);
        log(EventKind::Error, index, QN_OP_COMMIT, QN_CAUSE_COMMIT_TABLE);
        if (first_fault_cause_ == 0) first_fault_cause_ = QN_CAUSE_COMMIT_TABLE;
      }
    }
  }

  // step 3: pass 1, sum of squares
  float scale_down = pow2f(-step_exp_);
  float sum = 0.0f;
  if (!causes) {
    Acc partial[4];
    long j = 0;
    bool bad = false;
    for (const auto& entry : entries) {
      for (int e = 0; e < entry.count && !bad; e++, j++) {
        int addr = entry.grad + e / 8;
        if (!spad_known_[addr]) uncertain = true;
        uint32_t g = get32(spad_[addr], e % 8);
        if (nonfinite32(g) || exponent32(g) >= 56 + step_exp_) {
          bad = true;
          break;
        }
        float u = fmul(from_bits(g), scale_down);
        partial[j % 4].add(fmul(u, u));
      }
      if (bad) break;
    }

    if (bad) {
      causes |= QN_SKIP_GRAD_READ;
      raise_skipped();
    } else {
      sum = combine(combine(partial[0], partial[1]), combine(partial[2], partial[3])).result();
    }
  }

  // step 4: decision. An abort that arrived before it faults the step, and the next command to
  // dispatch, which ERR_INDEX names, is the one after the COMMIT.
  if (aborted) {
    fault(ring_tail_, QN_CAUSE_ABORT);
    causes |= QN_SKIP_FAULT;
  }

  // step 5: norm, clip and pass 2
  if (!causes) {
    NormClip nc = norm_clip(sum, clip_);
    norm = nc.norm;

    for (const auto& entry : entries) {
      float k = canon(-fmul(fmul(entry.eta, nc.clip), scale_down));
      for (int first = 0; first < entry.count; first += 16) {
        int copy_addr = entry.copy + first / 16;
        bool copy_known = true;
        for (int e = first; e < first + 16; e++) {
          int grad_addr = entry.grad + e / 8;
          int master_addr = entry.master + e / 8;
          float g = from_bits(get32(spad_[grad_addr], e % 8));
          float w = from_bits(get32(spad_[master_addr], e % 8));
          float updated = fadd(w, fmul(k, g));
          put32(spad_[master_addr], e % 8, bits(updated));
          put16(spad_[copy_addr], e % 16, f32_to_bf16(updated));
          if (e % 8 == 7) {
            bool known = spad_known_[grad_addr] && spad_known_[master_addr];
            spad_known_[master_addr] = known;
            copy_known = copy_known && known;
          }
        }
        spad_known_[copy_addr] = copy_known;
        if (!copy_known) uncertain = true;
      }
    }
  }

  bool skipped = causes != 0;
  if (uncertain) step_uncertain_ = true;
  if (step_uncertain_) log(EventKind::Uncertain, index, QN_OP_COMMIT);

  // step 6: loss scale
  int step_exp = step_exp_;
  if (skipped) {
    exp_ = std::max(exp_ - 1, std::max<int>(ls_min_, -126));
    ls_clean_ = 0;
  } else {
    ls_clean_ = (ls_clean_ + 1) & 0xFFFFu;
    if (ls_clean_ >= ls_interval_) {
      exp_ = std::min(exp_ + 1, ls_max_);
      ls_clean_ = 0;
    }
  }

  // step 7: health record and registers
  uint32_t flags = (skipped ? QN_HF_SKIPPED : 0u) | causes << QN_HF_CAUSE_SHIFT |
                   (static_cast<uint32_t>(step_exp) & 0xFFu) << QN_HF_EXP_SHIFT |
                   (static_cast<uint32_t>(exp_) & 0xFFu) << QN_HF_NEXT_EXP_SHIFT;
  uint32_t record[8] = {step_count_, bits(norm), nonfinite_count_, flags, first_fault_cause_, 0, 0, 0};

  // unknown data screened in the step leaves the count unknown, and the outcome too when
  // nothing else skipped the step
  h_known_ = {0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu};

  // Whether pass 1 runs to its end behind an abort is left open, so the norm is +0 or the
  // norm of the gradients.
  if (aborted) h_known_[1] = 0;
  if (step_uncertain_) {
    h_known_[2] = 0;
    h_known_[3] = ~((QN_SKIP_NONFINITE | QN_SKIP_OVERFLOW) << QN_HF_CAUSE_SHIFT);
    if (!skipped) {
      h_known_[1] = 0;
      h_known_[3] = 0xFFu << QN_HF_EXP_SHIFT;
    }
  }

  uint64_t slot = step_count_ & ((1u << rec_log2_) - 1);
  uint64_t addr = rec_base_ + 32 * slot;
  if (axi_error(addr, 32, true)) {
    mem_forget(addr, 32);
    err_order_known_ = true;
    err_index_ = index;
    err_cause_ = QN_CAUSE_REC_WRITE;
    pending_ = true;
    raise(QN_IRQ_ERROR);
    log(EventKind::Error, index, QN_OP_COMMIT, QN_CAUSE_REC_WRITE);
  } else {
    uint8_t bytes[32];
    for (int i = 0; i < 8; i++)
      for (int b = 0; b < 4; b++) bytes[4 * i + b] = static_cast<uint8_t>(record[i] >> (8 * b));
    mem_write(addr, bytes, 32);
    for (int i = 0; i < 4; i++)
      for (int b = 0; b < 4; b++)
        if (((h_known_[i] >> (8 * b)) & 0xFFu) != 0xFFu) mem_forget(addr + 4 * i + b, 1);
    if (!first_fault_known_) mem_forget(addr + 16, 4);
  }

  h_step_ = step_count_;
  h_norm_ = bits(norm);
  h_nonfinite_ = nonfinite_count_;
  h_flags_ = flags;
  raise(QN_IRQ_STEP_DONE);
  log(EventKind::StepDone, index, QN_OP_COMMIT, 0, flags);

  in_step_ = false;
  discarding_ = false;
  behind_error_ = false;
}

}  // namespace qn
