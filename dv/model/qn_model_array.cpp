// Convolution, fully connected and outer product commands
#include "qn_model.h"
#include "qn_model_cmd.h"

namespace qn {

void QnModel::run_conv(uint32_t index, const Command& cmd) {
  ConvFields f(cmd);
  int op = f.op;
  auto kernel = [&](int co, int ci, int ky, int kx) {
    return bf16_to_f32(get16(spad_[f.b + f.kernel_word(co, ci, ky, kx)], co % 16));
  };
  std::vector<Output> outputs;

  // forward and backward data
  if (op == QN_OP_CONV_FWD || op == QN_OP_CONV_BWD) {
    bool forward = op == QN_OP_CONV_FWD;
    int in_channels = forward ? f.cin : f.cout;
    int out_channels = forward ? f.cout : f.cin;
    MapShape input{f.a, in_channels, f.h, f.w, false};
    ResultMap result(MapShape{f.c, out_channels, f.oh, f.ow, f.fp32});

    for (int oc = 0; oc < out_channels; oc++) {
      for (int oy = 0; oy < f.oh; oy++) {
        for (int ox = 0; ox < f.ow; ox++) {
          Acc acc;
          for (int ic = 0; ic < in_channels; ic++) {
            for (int ky = 0; ky < f.k; ky++) {
              for (int kx = 0; kx < f.k; kx++) {
                int iy = oy + ky - f.pt;
                int ix = ox + kx - f.pl;
                if (iy < 0 || iy >= f.h || ix < 0 || ix >= f.w) continue;
                float weight = forward ? kernel(oc, ic, ky, kx)
                                       : kernel(ic, oc, f.k - 1 - ky, f.k - 1 - kx);
                acc.add(fmul(weight, map_value(spad_, input, ic, iy, ix)));
              }
            }
          }
          result.set(oc, oy, ox, acc.result());
        }
      }
    }
    result.append_to(outputs, f.fp32 ? QN_FMT_FP32 : QN_FMT_BF16);
    store_outputs(index, command_operands(cmd), outputs, op == QN_OP_CONV_BWD);
    return;
  }

  // weight gradient
  MapShape input{f.a, f.cin, f.h, f.w, false};
  MapShape error{f.b, f.cout, f.oh, f.ow, false};
  int slots = f.cin * f.k * f.k;
  int pass_slots = 4 * array_dim_;
  int last_first = (slots - 1) / pass_slots * pass_slots;
  bool split = slots - last_first <= array_dim_;
  std::vector<Word> gradient(2 * f.kernel_words(), Word{});

  for (int co = 0; co < f.cout; co++) {
    for (int s = 0; s < slots; s++) {
      int ci = s / (f.k * f.k);
      int ky = s / f.k % f.k;
      int kx = s % f.k;
      int word = 2 * f.kernel_word(co, ci, ky, kx) + (co % 16) / 8;
      int lane = co % 8;

      Acc phase[4];
      if (f.acc) phase[0] = Acc(from_bits(get32(spad_[f.c + word], lane)));
      bool phased = split && s >= last_first;

      for (int q = 0; q < f.oh * f.ow; q++) {
        int oy = q / f.ow;
        int ox = q % f.ow;
        int iy = oy + ky - f.pt;
        int ix = ox + kx - f.pl;
        if (iy < 0 || iy >= f.h || ix < 0 || ix >= f.w) continue;
        float term = fmul(map_value(spad_, error, co, oy, ox), map_value(spad_, input, ci, iy, ix));
        phase[phased ? q % 4 : 0].add(term);
      }

      Acc total = combine(combine(phase[0], phase[1]), combine(phase[2], phase[3]));
      put32(gradient[word], lane, canon_bits(bits(total.result())));
    }
  }

  for (size_t i = 0; i < gradient.size(); i++)
    outputs.push_back({f.c + static_cast<int>(i), gradient[i], QN_FMT_FP32, true});
  store_outputs(index, command_operands(cmd), outputs, true, f.acc);
}

void QnModel::run_fc(uint32_t index, const Command& cmd) {
  FcFields f(cmd);
  std::vector<Output> outputs;
  MapShape weights{f.a, 1, f.out, f.in, false};

  if (f.op == QN_OP_FC_FWD) {
    MapShape act{f.b, 1, f.img, f.in, false};
    MapShape target{f.c, 1, f.img, f.out, f.fp32};
    ResultMap result(target);
    for (int n = 0; n < f.img; n++) {
      for (int o = 0; o < f.out; o++) {
        Acc phase[4];
        if (f.acc) phase[0] = Acc(map_value(spad_, target, 0, n, o));
        for (int i = 0; i < f.in; i++)
          phase[i % 4].add(fmul(map_value(spad_, weights, 0, o, i), map_value(spad_, act, 0, n, i)));
        Acc total = combine(combine(phase[0], phase[1]), combine(phase[2], phase[3]));
        result.set(0, n, o, total.result());
      }
    }
    result.append_to(outputs, f.fp32 ? QN_FMT_FP32 : QN_FMT_BF16);
    store_outputs(index, command_operands(cmd), outputs, false, f.acc);
    return;
  }

  if (f.op == QN_OP_FC_BWD) {
    MapShape err{f.b, 1, f.img, f.out, false};
    MapShape target{f.c, 1, f.img, f.in, f.fp32};
    ResultMap result(target);
    for (int n = 0; n < f.img; n++) {
      for (int i = 0; i < f.in; i++) {
        Acc terms[16];
        for (int o = 0; o < f.out; o++)
          terms[o] = Acc(fmul(map_value(spad_, weights, 0, o, i), map_value(spad_, err, 0, n, o)));
        float sum = tree_sum(terms, 16).result();
        if (f.acc) sum = fadd(map_value(spad_, target, 0, n, i), sum);
        result.set(0, n, i, sum);
      }
    }
    result.append_to(outputs, f.fp32 ? QN_FMT_FP32 : QN_FMT_BF16);
    store_outputs(index, command_operands(cmd), outputs, true, f.acc);
    return;
  }

  // outer product
  MapShape error{f.a, 1, f.img, f.out, false};
  MapShape act{f.b, 1, f.img, f.in, false};
  MapShape target{f.c, 1, f.out, f.in, true};
  ResultMap result(target);
  for (int o = 0; o < f.out; o++) {
    for (int i = 0; i < f.in; i++) {
      Acc acc;
      if (f.acc) acc = Acc(map_value(spad_, target, 0, o, i));
      for (int n = 0; n < f.img; n++)
        acc.add(fmul(map_value(spad_, error, 0, n, o), map_value(spad_, act, 0, n, i)));
      result.set(0, o, i, acc.result());
    }
  }
  result.append_to(outputs, QN_FMT_FP32);
  store_outputs(index, command_operands(cmd), outputs, true, f.acc);
}

}  // namespace qn
