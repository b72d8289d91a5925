// Vector commands and the sigmoid
#include <cmath>
#include <fstream>
#include <regex>
#include <sstream>

#include "qn_model.h"
#include "qn_model_cmd.h"

namespace qn {

float QnModel::sigmoid(float x) const {
  if (std::isnan(x)) return from_bits(kCanonNan32);
  float magnitude = std::fabs(x);
  bool negative = x < 0.0f;
  if (magnitude >= 16.0f) return negative ? 0.0f : 1.0f;

  const SigmoidSegment* segment = &sigmoid_[0];
  for (const auto& candidate : sigmoid_) {
    if (candidate.lower <= magnitude) segment = &candidate;
  }

  float poly = segment->coeff[5];
  for (int i = 4; i >= 0; i--) poly = fadd(fmul(poly, magnitude), segment->coeff[i]);
  return negative ? fsub(1.0f, poly) : poly;
}

// Reads every 32'h literal of the table file in order, seven per segment: the lower bound of
// |x| followed by the coefficients of x^0 to x^5. Used once the table is written.
bool QnModel::load_sigmoid_table(const std::string& path) {
  std::ifstream file(path);
  if (!file) return false;
  std::stringstream text;
  text << file.rdbuf();
  std::string content = text.str();

  std::regex literal("32'[hH]([0-9a-fA-F_]+)");
  std::vector<uint32_t> values;
  for (auto it = std::sregex_iterator(content.begin(), content.end(), literal);
       it != std::sregex_iterator(); ++it) {
    std::string digits;
    for (char ch : (*it)[1].str())
      if (ch != '_') digits += ch;
    values.push_back(static_cast<uint32_t>(std::stoul(digits, nullptr, 16)));
  }
  if (values.empty() || values.size() % 7 != 0) return false;

  std::vector<SigmoidSegment> table;
  for (size_t i = 0; i < values.size(); i += 7) {
    SigmoidSegment segment;
    segment.lower = from_bits(values[i]);
    for (int c = 0; c < 6; c++) segment.coeff[c] = from_bits(values[i + 1 + c]);
    table.push_back(segment);
  }
  sigmoid_ = table;
  return true;
}

void QnModel::run_vector(uint32_t index, const Command& cmd) {
  VecFields f(cmd);
  int op = f.op;
  int out_format = f.c_fp32 ? QN_FMT_FP32 : QN_FMT_BF16;
  float imm = from_bits(f.imm);
  int exponent = in_step_ ? step_exp_ : exp_;
  std::vector<Output> outputs;
  bool gradient = op == QN_OP_BIAS_GRAD || op == QN_OP_RELU_BWD || op == QN_OP_SIGMOID_BWD ||
                  op == QN_OP_MAXPOOL_BWD || op == QN_OP_AVGPOOL_BWD || op == QN_OP_MSE_GRAD;

  MapShape a{f.a, f.ch, f.h, f.w, f.a_fp32};
  MapShape b{f.b, f.ch, f.h, f.w, f.b_fp32};
  MapShape c{f.c, f.ch, f.h, f.w, f.c_fp32};
  MapShape b_vector{f.b, 1, 1, f.ch, f.b_fp32};
  MapShape c_vector{f.c, 1, 1, f.ch, f.c_fp32};
  int ph = f.h / 2;
  int pw = f.w / 2;

  if ((op == QN_OP_SIGMOID || op == QN_OP_SIGMOID_BWD) && sigmoid_.empty()) {
    log(EventKind::Warning, index, op, 0, 0, "sigmoid table not loaded");
    for (const auto& operand : command_operands(cmd))
      if (operand.output) spad_forget(operand.first, operand.last - operand.first + 1);
    if (in_step_) step_uncertain_ = true;
    return;
  }

  switch (op) {
    case QN_OP_BIAS_GRAD: {
      ResultMap result(c_vector);
      int lane_count = lanes(f.a_fp32);
      for (int ch = 0; ch < f.ch; ch++) {
        Acc partial[32];
        for (int y = 0; y < f.h; y++) {
          for (int x = 0; x < f.w; x++) {
            int m = y * a.row_words() + x / lane_count;
            int j = lane_count * m + x % lane_count;
            partial[j % 32].add(map_value(spad_, a, ch, y, x));
          }
        }
        float total = tree_sum(partial, 32).result();
        result.set(0, 0, ch, fadd(map_value(spad_, b_vector, 0, 0, ch), total));
      }
      result.append_to(outputs, out_format);
      break;
    }

    case QN_OP_MAXPOOL: {
      ResultMap result(MapShape{f.c, f.ch, ph, pw, f.c_fp32});
      ResultMap mask(MapShape{f.b, f.ch, ph, pw, false});
      for (int ch = 0; ch < f.ch; ch++) {
        for (int y = 0; y < ph; y++) {
          for (int x = 0; x < pw; x++) {
            float window[4];
            for (int i = 0; i < 4; i++)
              window[i] = map_value(spad_, a, ch, 2 * y + i / 2, 2 * x + i % 2);
            int best = 0;
            for (int i = 1; i < 4 && !std::isnan(window[best]); i++) {
              if (std::isnan(window[i]) || window[i] > window[best]) best = i;
            }
            result.set(ch, y, x, canon(window[best]));
            mask.set_raw16(ch, y, x, static_cast<uint16_t>(best));
          }
        }
      }
      mask.append_to(outputs, QN_FMT_RAW);
      result.append_to(outputs, out_format);
      break;
    }

    case QN_OP_MAXPOOL_BWD: {
      MapShape pooled{f.a, f.ch, ph, pw, f.a_fp32};
      MapShape mask{f.b, f.ch, ph, pw, false};
      ResultMap result(c);
      for (int ch = 0; ch < f.ch; ch++) {
        for (int y = 0; y < f.h; y++) {
          for (int x = 0; x < f.w; x++) {
            uint16_t chosen = get16(spad_[mask.word(ch, y / 2, x / 2)], mask.lane(x / 2));
            int position = (y % 2) * 2 + x % 2;
            float value = static_cast<int>(chosen & 3u) == position ? canon(map_value(spad_, pooled, ch, y / 2, x / 2))
                                                    : 0.0f;
            result.set(ch, y, x, value);
          }
        }
      }
      result.append_to(outputs, out_format);
      break;
    }

    case QN_OP_AVGPOOL: {
      ResultMap result(MapShape{f.c, f.ch, ph, pw, f.c_fp32});
      for (int ch = 0; ch < f.ch; ch++) {
        for (int y = 0; y < ph; y++) {
          for (int x = 0; x < pw; x++) {
            float top = fadd(map_value(spad_, a, ch, 2 * y, 2 * x), map_value(spad_, a, ch, 2 * y, 2 * x + 1));
            float bottom = fadd(map_value(spad_, a, ch, 2 * y + 1, 2 * x),
                                map_value(spad_, a, ch, 2 * y + 1, 2 * x + 1));
            result.set(ch, y, x, fmul(fadd(top, bottom), 0.25f));
          }
        }
      }
      result.append_to(outputs, out_format);
      break;
    }

    case QN_OP_AVGPOOL_BWD: {
      MapShape pooled{f.a, f.ch, ph, pw, f.a_fp32};
      ResultMap result(c);
      for (int ch = 0; ch < f.ch; ch++)
        for (int y = 0; y < f.h; y++)
          for (int x = 0; x < f.w; x++)
            result.set(ch, y, x, fmul(map_value(spad_, pooled, ch, y / 2, x / 2), 0.25f));
      result.append_to(outputs, out_format);
      break;
    }

    default: {
      // element-wise
      ResultMap result(c);
      for (int ch = 0; ch < f.ch; ch++) {
        for (int y = 0; y < f.h; y++) {
          for (int x = 0; x < f.w; x++) {
            float av = map_value(spad_, a, ch, y, x);
            float value = 0.0f;
            switch (op) {
              case QN_OP_BIAS_ADD:
                value = fadd(av, map_value(spad_, b_vector, 0, 0, ch));
                break;
              case QN_OP_RELU:
                value = std::isnan(av) ? canon(av) : (av > 0.0f ? av : 0.0f);
                break;
              case QN_OP_RELU_BWD:
                value = map_value(spad_, b, ch, y, x) > 0.0f ? canon(av) : 0.0f;
                break;
              case QN_OP_SIGMOID:
                value = sigmoid(av);
                break;
              case QN_OP_SIGMOID_BWD: {
                float s = sigmoid(map_value(spad_, b, ch, y, x));
                value = fmul(av, fmul(s, fsub(1.0f, s)));
                break;
              }
              case QN_OP_MSE_GRAD:
                value = fmul(fmul(fsub(av, map_value(spad_, b, ch, y, x)), imm), pow2f(exponent));
                break;
              case QN_OP_SCALE:
                value = fmul(av, imm);
                break;
              case QN_OP_CVT:
                value = canon(av);
                break;
              case QN_OP_ADD:
                value = fadd(av, map_value(spad_, b, ch, y, x));
                break;
              default:
                break;
            }
            result.set(ch, y, x, value);
          }
        }
      }
      result.append_to(outputs, out_format);
      break;
    }
  }

  // The unit streams the output while it still reads the inputs, so a partial overlap can feed
  // overwritten input words into output words that overlap nothing.
  std::vector<Operand> operands = command_operands(cmd);
  bool aliased = false;
  for (const auto& out : operands) {
    if (!out.output) continue;
    for (const auto& in : operands) {
      if (in.output || out.last < in.first || in.last < out.first) continue;
      bool exact = out.map && in.map && out.first == in.first && out.last == in.last &&
                   out.fp32 == in.fp32;
      if (!exact) aliased = true;
    }
  }
  if (aliased)
    for (auto& out : outputs) out.known = false;

  store_outputs(index, operands, outputs, gradient);
}

}  // namespace qn
