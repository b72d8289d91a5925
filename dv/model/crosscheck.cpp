// Runs random array commands on the model and writes .npy files for qn_ref.py check
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "qn_model.h"
#include "qn_model_fp.h"

using namespace qn;

static std::string out_dir;
static std::mt19937 rng(12345);

static void save_npy(const std::string& name, const std::vector<int>& shape, const void* data,
                     size_t element_bytes, const char* descr) {
  std::string dims;
  size_t count = 1;
  for (int d : shape) {
    dims += std::to_string(d) + ",";
    count *= d;
  }
  std::string header = "{'descr': '" + std::string(descr) + "', 'fortran_order': False, 'shape': (" +
                       dims + "), }";
  while ((10 + header.size() + 1) % 64) header += ' ';
  header += '\n';
  FILE* file = std::fopen((out_dir + "/" + name).c_str(), "wb");
  uint16_t length = static_cast<uint16_t>(header.size());
  std::fwrite("\x93NUMPY\x01\x00", 1, 8, file);
  std::fwrite(&length, 2, 1, file);
  std::fwrite(header.data(), 1, header.size(), file);
  std::fwrite(data, element_bytes, count, file);
  std::fclose(file);
}

static std::vector<uint16_t> random_bf16(size_t count) {
  std::normal_distribution<float> normal(0.0f, 1.0f);
  std::vector<uint16_t> values(count);
  for (auto& value : values) value = f32_to_bf16(normal(rng));
  return values;
}

static std::vector<uint32_t> random_fp32(size_t count) {
  std::normal_distribution<float> normal(0.0f, 1.0f);
  std::vector<uint32_t> values(count);
  for (auto& value : values) value = bits(normal(rng));
  return values;
}

// scratchpad packing, lane = innermost index mod L
struct Packer {
  QnModel& model;

  void put16(int word, int lane, uint16_t value) {
    Word data = model.spad_word(word);
    data[2 * lane] = static_cast<uint8_t>(value);
    data[2 * lane + 1] = static_cast<uint8_t>(value >> 8);
    model.spad_write(word, data);
  }

  void put32(int word, int lane, uint32_t value) {
    Word data = model.spad_word(word);
    std::memcpy(&data[4 * lane], &value, 4);
    model.spad_write(word, data);
  }

  uint32_t get32(int word, int lane) {
    uint32_t value;
    std::memcpy(&value, &model.spad_word(word)[4 * lane], 4);
    return value;
  }

  void clear(int first, int count) {
    for (int i = first; i < first + count; i++) model.spad_write(i, Word{});
  }

  // rows x columns matrix (maps use rows = channels * H)
  void matrix16(int base, int rows, int cols, const std::vector<uint16_t>& values) {
    int row_words = (cols + 15) / 16;
    clear(base, rows * row_words);
    for (int r = 0; r < rows; r++)
      for (int c = 0; c < cols; c++) put16(base + r * row_words + c / 16, c % 16, values[r * cols + c]);
  }

  void matrix32(int base, int rows, int cols, const std::vector<uint32_t>& values) {
    int row_words = (cols + 7) / 8;
    clear(base, rows * row_words);
    for (int r = 0; r < rows; r++)
      for (int c = 0; c < cols; c++) put32(base + r * row_words + c / 8, c % 8, values[r * cols + c]);
  }

  std::vector<uint32_t> read32(int base, int rows, int cols) {
    int row_words = (cols + 7) / 8;
    std::vector<uint32_t> values;
    for (int r = 0; r < rows; r++)
      for (int c = 0; c < cols; c++) values.push_back(get32(base + r * row_words + c / 8, c % 8));
    return values;
  }

  void kernel(int base, int cout, int cin, int k, const std::vector<uint16_t>& values) {
    clear(base, (cout + 15) / 16 * cin * k * k);
    for (int co = 0; co < cout; co++)
      for (int ci = 0; ci < cin; ci++)
        for (int ky = 0; ky < k; ky++)
          for (int kx = 0; kx < k; kx++)
            put16(base + ((co / 16 * cin + ci) * k + ky) * k + kx, co % 16,
                  values[((co * cin + ci) * k + ky) * k + kx]);
  }

  void gradient(int base, int cout, int cin, int k, const std::vector<uint32_t>& values) {
    clear(base, 2 * (cout + 15) / 16 * cin * k * k);
    for (int co = 0; co < cout; co++)
      for (int ci = 0; ci < cin; ci++)
        for (int ky = 0; ky < k; ky++)
          for (int kx = 0; kx < k; kx++)
            put32(base + 2 * (((co / 16 * cin + ci) * k + ky) * k + kx) + co % 16 / 8, co % 8,
                  values[((co * cin + ci) * k + ky) * k + kx]);
  }

  std::vector<uint32_t> read_gradient(int base, int cout, int cin, int k) {
    std::vector<uint32_t> values;
    for (int co = 0; co < cout; co++)
      for (int ci = 0; ci < cin; ci++)
        for (int ky = 0; ky < k; ky++)
          for (int kx = 0; kx < k; kx++)
            values.push_back(get32(base + 2 * (((co / 16 * cin + ci) * k + ky) * k + kx) + co % 16 / 8, co % 8));
    return values;
  }
};

static int failures = 0;

static void execute(QnModel& model, const Command& cmd) {
  model.push_command(cmd);
  model.run();
  for (const auto& event : model.events()) {
    if (event.kind == EventKind::Error || event.kind == EventKind::Uncertain) {
      std::printf("crosscheck: opcode 0x%02x gave event %d cause 0x%02x\n", static_cast<unsigned>(cmd.get(QN_F_OP)),
                  static_cast<int>(event.kind), event.cause);
      failures++;
    }
  }
}

static Command conv(uint32_t opcode, int cin, int cout, int h, int w, int k, int edge, int pad, bool acc) {
  Command cmd;
  cmd.set(QN_F_OP, opcode).set(QN_F_ARR_A, 0).set(QN_F_ARR_B, 2000).set(QN_F_ARR_C, 4000);
  cmd.set(QN_F_CONV_CIN, cin - 1).set(QN_F_CONV_COUT, cout - 1).set(QN_F_CONV_H, h - 1);
  cmd.set(QN_F_CONV_W, w - 1).set(QN_F_CONV_K, k - 1).set(QN_F_ARR_EDGE, edge).set(QN_F_ARR_PAD, pad);
  cmd.set(QN_F_ARR_FP32, 1).set(QN_F_ARR_ACC, acc);
  return cmd;
}

static Command fc(uint32_t opcode, int img, int in, int out, bool acc) {
  Command cmd;
  cmd.set(QN_F_OP, opcode).set(QN_F_ARR_A, 0).set(QN_F_ARR_B, 2000).set(QN_F_ARR_C, 4000);
  cmd.set(QN_F_FC_IMG, img - 1).set(QN_F_FC_IN, in - 1).set(QN_F_FC_OUT, out - 1);
  cmd.set(QN_F_ARR_FP32, 1).set(QN_F_ARR_ACC, acc);
  return cmd;
}

static QnModel fresh(int dim) {
  QnModel model(dim);
  model.apb_write(QN_REG_RING_BASE_LO, 0x10000);
  model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  return model;
}

int main(int argc, char** argv) {
  out_dir = argc > 1 ? argv[1] : ".";
  for (int dim : {16, 4}) {
    std::string tag = "n" + std::to_string(dim) + "_";

    // conv forward: two output tiles, two words per row, top and left padding
    {
      QnModel model = fresh(dim);
      Packer pack{model};
      int cin = 3, cout = 20, h = 7, w = 18, k = 3, pad = 1;
      auto x = random_bf16(cin * h * w);
      auto kw = random_bf16(cout * cin * k * k);
      pack.matrix16(0, cin * h, w, x);
      pack.kernel(2000, cout, cin, k, kw);
      execute(model, conv(QN_OP_CONV_FWD, cin, cout, h, w, k, QN_EDGE_TOP | QN_EDGE_LEFT, pad, false));
      int oh = h + pad - k + 1, ow = w + pad - k + 1;
      auto out = pack.read32(4000, cout * oh, ow);
      save_npy(tag + "conv_fwd_x.npy", {cin, h, w}, x.data(), 2, "<u2");
      save_npy(tag + "conv_fwd_w.npy", {cout, cin, k, k}, kw.data(), 2, "<u2");
      save_npy(tag + "conv_fwd_out.npy", {cout, oh, ow}, out.data(), 4, "<u4");
    }

    // conv backward data, padding 2 on every edge
    {
      QnModel model = fresh(dim);
      Packer pack{model};
      int cin = 5, cout = 18, h = 6, w = 17, k = 3, pad = 2;
      auto e = random_bf16(cout * h * w);
      auto kw = random_bf16(cout * cin * k * k);
      pack.matrix16(0, cout * h, w, e);
      pack.kernel(2000, cout, cin, k, kw);
      execute(model, conv(QN_OP_CONV_BWD, cin, cout, h, w, k, 0xF, pad, false));
      int oh = h + 2 * pad - k + 1, ow = w + 2 * pad - k + 1;
      auto out = pack.read32(4000, cin * oh, ow);
      save_npy(tag + "conv_bwd_e.npy", {cout, h, w}, e.data(), 2, "<u2");
      save_npy(tag + "conv_bwd_w.npy", {cout, cin, k, k}, kw.data(), 2, "<u2");
      save_npy(tag + "conv_bwd_out.npy", {cin, oh, ow}, out.data(), 4, "<u4");
    }

    // weight gradient with ACC, 5 and 2 input channels
    for (int cin : {5, 2}) {
      QnModel model = fresh(dim);
      Packer pack{model};
      int cout = 18, h = 8, w = 9, k = 3, pad = 1;
      int oh = h, ow = w;
      auto x = random_bf16(cin * h * w);
      auto e = random_bf16(cout * oh * ow);
      auto init = random_fp32(cout * cin * k * k);
      pack.matrix16(0, cin * h, w, x);
      pack.matrix16(2000, cout * oh, ow, e);
      pack.gradient(4000, cout, cin, k, init);
      execute(model, conv(QN_OP_CONV_WGRAD, cin, cout, h, w, k, 0xF, pad, true));
      auto out = pack.read_gradient(4000, cout, cin, k);
      std::string name = tag + "wgrad" + std::to_string(cin) + "_";
      save_npy(name + "x.npy", {cin, h, w}, x.data(), 2, "<u2");
      save_npy(name + "e.npy", {cout, oh, ow}, e.data(), 2, "<u2");
      save_npy(name + "init.npy", {cout, cin, k, k}, init.data(), 4, "<u4");
      save_npy(name + "out.npy", {cout, cin, k, k}, out.data(), 4, "<u4");
    }

    // fully connected forward with ACC, backward, outer with ACC
    {
      QnModel model = fresh(dim);
      Packer pack{model};
      int img = 3, in = 40, out_n = 20;
      auto weights = random_bf16(out_n * in);
      auto x = random_bf16(img * in);
      auto init = random_fp32(img * out_n);
      pack.matrix16(0, out_n, in, weights);
      pack.matrix16(2000, img, in, x);
      pack.matrix32(4000, img, out_n, init);
      execute(model, fc(QN_OP_FC_FWD, img, in, out_n, true));
      auto out = pack.read32(4000, img, out_n);
      save_npy(tag + "fc_fwd_w.npy", {out_n, in}, weights.data(), 2, "<u2");
      save_npy(tag + "fc_fwd_x.npy", {img, in}, x.data(), 2, "<u2");
      save_npy(tag + "fc_fwd_init.npy", {img, out_n}, init.data(), 4, "<u4");
      save_npy(tag + "fc_fwd_out.npy", {img, out_n}, out.data(), 4, "<u4");
    }
    {
      QnModel model = fresh(dim);
      Packer pack{model};
      int img = 3, in = 40, out_n = 13;
      auto weights = random_bf16(out_n * in);
      auto e = random_bf16(img * out_n);
      pack.matrix16(0, out_n, in, weights);
      pack.matrix16(2000, img, out_n, e);
      execute(model, fc(QN_OP_FC_BWD, img, in, out_n, false));
      auto out = pack.read32(4000, img, in);
      save_npy(tag + "fc_bwd_w.npy", {out_n, in}, weights.data(), 2, "<u2");
      save_npy(tag + "fc_bwd_e.npy", {img, out_n}, e.data(), 2, "<u2");
      save_npy(tag + "fc_bwd_out.npy", {img, in}, out.data(), 4, "<u4");
    }
    {
      QnModel model = fresh(dim);
      Packer pack{model};
      int img = 5, in = 21, out_n = 20;
      auto s = random_bf16(img * out_n);
      auto x = random_bf16(img * in);
      auto init = random_fp32(out_n * in);
      pack.matrix16(0, img, out_n, s);
      pack.matrix16(2000, img, in, x);
      pack.matrix32(4000, out_n, in, init);
      execute(model, fc(QN_OP_OUTER, img, in, out_n, true));
      auto out = pack.read32(4000, out_n, in);
      save_npy(tag + "outer_s.npy", {img, out_n}, s.data(), 2, "<u2");
      save_npy(tag + "outer_x.npy", {img, in}, x.data(), 2, "<u2");
      save_npy(tag + "outer_init.npy", {out_n, in}, init.data(), 4, "<u4");
      save_npy(tag + "outer_out.npy", {out_n, in}, out.data(), 4, "<u4");
    }

    // bias gradient over an FP32 map
    {
      QnModel model = fresh(dim);
      Packer pack{model};
      int ch = 3, h = 5, w = 20;
      auto a = random_fp32(ch * h * w);
      auto init = random_fp32(ch);
      pack.matrix32(0, ch * h, w, a);
      pack.matrix32(2000, 1, ch, init);
      Command cmd;
      cmd.set(QN_F_OP, QN_OP_BIAS_GRAD).set(QN_F_VEC_A, 0).set(QN_F_VEC_B, 2000).set(QN_F_VEC_C, 4000);
      cmd.set(QN_F_VEC_CH, ch - 1).set(QN_F_VEC_H, h - 1).set(QN_F_VEC_W, w - 1);
      cmd.set(QN_F_VEC_A_FP32, 1).set(QN_F_VEC_B_FP32, 1).set(QN_F_VEC_C_FP32, 1);
      execute(model, cmd);
      auto out = pack.read32(4000, 1, ch);
      save_npy(tag + "bias_grad_a.npy", {ch, h, w}, a.data(), 4, "<u4");
      save_npy(tag + "bias_grad_init.npy", {ch}, init.data(), 4, "<u4");
      save_npy(tag + "bias_grad_out.npy", {ch}, out.data(), 4, "<u4");
    }
  }

  std::printf("crosscheck: files written to %s\n", out_dir.c_str());
  return failures ? 1 : 0;
}
