// LOAD, LOAD_CVT, STORE and STORE_CVT
#include <map>
#include <set>

#include "qn_model.h"
#include "qn_model_cmd.h"

namespace qn {

void QnModel::run_dma(uint32_t index, const Command& cmd) {
  DmaFields f(cmd);
  int resp = 0;
  bool mixed = false;
  auto note_error = [&](int error) {
    if (error && !resp) resp = error;
    if (error && error != resp) mixed = true;
  };

  // The bursts of one command complete in any order, so a command that meets both SLVERR and
  // DECERR may record either cause, as ERR_CAUSE and as the first fault of its step.
  auto transfer_fault = [&]() {
    bool first = in_step_ && first_fault_cause_ == 0;
    fault(index, resp == 3 ? QN_CAUSE_AXI_DECERR : QN_CAUSE_AXI_SLVERR);
    if (!mixed) return;
    err_order_known_ = false;
    if (first) first_fault_known_ = false;
  };

  if (f.load) {
    int format = f.cvt ? QN_FMT_BF16 : f.fmt;
    std::vector<Output> outputs;

    f.for_each_beat([&](int addr, uint64_t beat) {
      Output out{addr, Word{}, format, true};
      int span = f.beat_span();
      for (int b = 0; b < span; b += kWordBytes) note_error(axi_error(beat + b, kWordBytes, false));
      for (int b = 0; b < span; b++) out.known = out.known && mem_known(beat + b);

      if (f.cvt) {
        uint8_t raw[64];
        mem_read(beat, raw, 64);
        for (int lane = 0; lane < 16; lane++) {
          uint32_t value = raw[4 * lane] | raw[4 * lane + 1] << 8 | raw[4 * lane + 2] << 16 |
                           static_cast<uint32_t>(raw[4 * lane + 3]) << 24;
          put16(out.word, lane, f32_to_bf16(from_bits(value)));
        }
      } else {
        mem_read(beat, out.word.data(), 32);
      }
      outputs.push_back(out);
    });

    if (resp) {
      transfer_fault();
      for (const auto& out : outputs) spad_known_[out.addr] = false;
      if (in_step_) step_uncertain_ = true;
      if (in_step_) behind_error_ = true;
      return;
    }

    // a word named twice with different data ends up with either
    std::map<int, std::pair<Word, bool>> final_value;
    std::set<int> conflict;
    for (const auto& out : outputs) {
      auto it = final_value.find(out.addr);
      if (it != final_value.end() &&
          (it->second.first != out.word || !it->second.second || !out.known))
        conflict.insert(out.addr);
      final_value[out.addr] = {out.word, out.known};

      if (out.known)
        screen(out.word, format, false);
      else if (in_step_ && format != QN_FMT_RAW)
        step_uncertain_ = true;
    }

    for (const auto& entry : final_value) {
      bool known = entry.second.second && !conflict.count(entry.first);
      if (known) spad_[entry.first] = entry.second.first;
      spad_known_[entry.first] = known;
    }
    return;
  }

  // stores
  std::map<uint64_t, std::pair<Word, bool>> beats;
  std::map<uint64_t, bool> conflict;
  f.for_each_beat([&](int addr, uint64_t base) {
    const Word& word = spad_[addr];
    bool known = spad_known_[addr];
    for (int b = 0; b < f.beat_span(); b += kWordBytes)
      note_error(axi_error(base + b, kWordBytes, true));

    std::vector<std::pair<uint64_t, Word>> pieces;
    if (f.cvt) {
      Word low{}, high{};
      for (int lane = 0; lane < 8; lane++) {
        put32(low, lane, canon_bits(bits(bf16_to_f32(get16(word, lane)))));
        put32(high, lane, canon_bits(bits(bf16_to_f32(get16(word, lane + 8)))));
      }
      pieces.push_back({base, low});
      pieces.push_back({base + 32, high});
    } else {
      pieces.push_back({base, word});
    }

    for (const auto& piece : pieces) {
      auto it = beats.find(piece.first);
      if (it != beats.end() && (it->second.first != piece.second || !it->second.second || !known))
        conflict[piece.first] = true;
      beats[piece.first] = {piece.second, known};
    }
  });

  if (resp) {
    transfer_fault();
    for (const auto& beat : beats) mem_forget(beat.first, 32);
    if (in_step_) behind_error_ = true;
    return;
  }

  for (const auto& beat : beats) {
    mem_write(beat.first, beat.second.first.data(), 32);
    if (!beat.second.second || conflict.count(beat.first)) mem_forget(beat.first, 32);
  }
}

}  // namespace qn
