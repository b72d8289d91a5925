// Runs the harness command streams on the reference model alone, to catch test mistakes early

#include <cstdio>
#include <cstdlib>
#include <sys/stat.h>
#include <random>
#include <string>

#include "qn_cases.h"
#include "qn_conv.h"
#include "qn_model.h"
#include "qn_train.h"

namespace {

int failures = 0;

void expect(bool ok, const std::string& what) {
  if (!ok) {
    printf("FAIL model_check: %s\n", what.c_str());
    failures++;
  }
}

struct ModelBench {
  std::mt19937_64 rng{1};
  qn::QnModel model{QN_ARRAY_DIM};

  uint16_t random_bf16(float scale) { return qn_random_bf16(rng, scale); }
  void write_mem(uint64_t addr, const void* data, size_t bytes) {
    model.mem_write(addr, data, bytes);
  }
  void push(const std::vector<QnCmd>& cmds) {
    for (const auto& cmd : cmds) {
      expect(cmd.opcode() != QN_OP_NOP, "a builder gave a NOP");
      qn::Command out;
      cmd.bytes(out.bytes.data());
      model.push_command(out);
      model.run();
    }
  }
  void setup_ring(uint64_t base, uint32_t log2) {
    model.apb_write(QN_REG_RING_BASE_LO, uint32_t(base) & 0xFFFFFF00u);
    model.apb_write(QN_REG_RING_BASE_HI, uint32_t(base >> 32));
    model.apb_write(QN_REG_RING_LOG2, log2);
    model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE);
  }
  int count(qn::EventKind kind) const {
    int total = 0;
    for (const auto& event : model.events())
      if (event.kind == kind) total++;
    return total;
  }
  void print_notes() const {
    for (const auto& event : model.events())
      if (event.kind == qn::EventKind::Warning || event.kind == qn::EventKind::Uncertain)
        printf("  model: %s (index %u, opcode 0x%02x)\n", event.text.c_str(), event.index, event.opcode);
  }
};

void conv_stream() {
  using namespace conv;
  ModelBench bench;
  bench.setup_ring(kRingBase, 6);
  bench.model.apb_write(QN_REG_REC_BASE_LO, uint32_t(kRecordBase));
  bench.model.apb_write(QN_REG_REC_BASE_HI, uint32_t(kRecordBase >> 32));
  bench.model.apb_write(QN_REG_REC_LOG2, kRecordLog2);
  bench.model.apb_write(QN_REG_LS_INTERVAL, 1);
  write_layer_data(bench, 2);
  bench.push(layer_prologue());
  bench.push(layer_step(0));
  bench.push(layer_step(1));
  bench.print_notes();

  expect(bench.count(qn::EventKind::Error) == 0, "conv layer stream raised an error");
  expect(bench.count(qn::EventKind::StepSkipped) == 0, "conv layer stream skipped a step");
  expect(bench.count(qn::EventKind::StepDone) == 2, "conv layer stream did not finish two steps");
  expect(bench.model.apb_read(QN_REG_LS_EXP) == 18, "loss scale did not grow twice");
  uint64_t known = 0;
  for (uint64_t addr = output_base(0); addr < output_base(0) + kOutputBytes; addr++)
    known += bench.model.mem_known(addr);
  printf("  conv layer: %d events, H_NORM 0x%08x, %llu known output bytes of image 0\n",
         int(bench.model.events().size()), bench.model.apb_read(QN_REG_H_NORM),
         (unsigned long long)known);
  const struct {
    const char* name;
    uint64_t offset, bytes;
  } parts[] = {{"Y", kOutY, 0x8000},          {"Z", kOutZ, 0x8000},
               {"E", kOutE, 0x8000},          {"DX", kOutDx, 0x8000},
               {"Y FP32", kOutYCvt, 0x4000},  {"grad", kOutGrad, 64},
               {"master", kOutMaster, 64},    {"copy", kOutCopy, 32}};
  for (const auto& part : parts) {
    uint64_t count = 0;
    for (uint64_t i = 0; i < part.bytes; i++)
      count += bench.model.mem_known(output_base(1) + part.offset + i);
    expect(count == part.bytes, std::string("image 1 ") + part.name + ": " +
                                    std::to_string(count) + " of " + std::to_string(part.bytes) +
                                    " bytes known");
  }

  ModelBench fp32;
  fp32.setup_ring(kRingBase, 6);
  write_layer_data(fp32, 1);
  fp32.push(forward_fp32());
  expect(fp32.count(qn::EventKind::Error) == 0, "FP32 forward stream raised an error");
  expect(fp32.model.mem_known(kFp32Out) && fp32.model.mem_known(kFp32Out + kFp32OutBytes - 1),
         "FP32 forward output unknown");
}

void malformed_stream() {
  using namespace errors;
  ModelBench bench;
  bench.setup_ring(kRing, 4);
  std::vector<uint8_t> data(0x4000, 0x3C);
  bench.write_mem(kSource, data.data(), data.size());
  bench.write_mem(kSourceB, data.data(), data.size());
  bench.write_mem(kMasters, data.data(), 64);
  bench.push({qn_load(QN_FMT_BF16, kSpA, kSource, 64), qn_load(QN_FMT_BF16, kSpB, kSourceB, 64),
              qn_load(QN_FMT_FP32, kSpMaster, kMasters, 2)});
  expect(bench.count(qn::EventKind::Error) == 0, "malformed setup raised an error");

  uint32_t head = 3;
  for (const auto& entry : malformed_cases()) {
    bench.push(entry.cmds);
    uint32_t index = (head + entry.bad_offset) & 15;
    head += uint32_t(entry.cmds.size());
    uint32_t cause = bench.model.apb_read(QN_REG_ERR_CAUSE);
    uint32_t err_index = bench.model.apb_read(QN_REG_ERR_INDEX);
    bool pending = bench.model.apb_read(QN_REG_STATUS) & QN_STAT_PENDING;
    char text[200];
    snprintf(text, sizeof text,
             "%s: model cause 0x%02x index %u pending %d, test expects 0x%02x %u %d",
             entry.name.c_str(), cause, err_index, pending, entry.cause, index, entry.pending);
    expect(cause == entry.cause && err_index == index && pending == entry.pending, text);
    bench.model.apb_write(QN_REG_CTRL, QN_CTRL_ENABLE | QN_CTRL_PEND_CLEAR);
    bench.model.apb_write(QN_REG_ERR_CAUSE, 0);
  }
  bench.print_notes();
}

// The train200 stream and its loss curve against NumPy, on the model alone.
void train_stream() {
  using namespace train;
  ModelBench bench;
  bench.setup_ring(kRingBase, 8);
  bench.model.apb_write(QN_REG_REC_BASE_LO, uint32_t(kRecordMem));
  bench.model.apb_write(QN_REG_REC_BASE_HI, uint32_t(kRecordMem >> 32));
  bench.model.apb_write(QN_REG_REC_LOG2, 4);
  Params params = write_data(bench);
  bench.push(prologue());
  for (uint32_t index = 0; index < kSteps; index++) bench.push(step(index));
  bench.push(epilogue());
  bench.print_notes();
  expect(bench.count(qn::EventKind::Error) == 0, "train200 stream raised an error");
  expect(bench.count(qn::EventKind::StepSkipped) == 0, "train200 stream skipped a step");
  expect(bench.count(qn::EventKind::StepDone) == int(kSteps), "train200 stream left steps open");

  auto read = [&](uint64_t addr, void* data, size_t bytes) {
    bench.model.mem_read(addr, data, bytes);
  };
  std::vector<double> curve = losses(read, kSteps);
  printf("  train200 on the model: loss %.6g at step 0, %.6g at step %u\n", curve.front(),
         curve.back(), kSteps - 1);
  std::string dir = "build/tb/train200_model";
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(dir.c_str(), 0755);
  std::string failed = numpy_check(dir, params, read, curve);
  expect(failed.empty(), "train200 loss curve differs from NumPy: " + failed);
}

// The util_step stream must run without an error or a skipped step.
void util_stream() {
  using namespace util;
  ModelBench bench;
  bench.setup_ring(kRingBase, 8);
  bench.model.apb_write(QN_REG_REC_BASE_LO, uint32_t(kRecordMem));
  bench.model.apb_write(QN_REG_REC_BASE_HI, uint32_t(kRecordMem >> 32));
  write_data(bench);
  bench.push(prologue());
  bench.push(step());
  bench.print_notes();
  expect(bench.count(qn::EventKind::Error) == 0, "util_step stream raised an error");
  expect(bench.count(qn::EventKind::StepSkipped) == 0, "util_step stream skipped its step");
  expect(bench.count(qn::EventKind::StepDone) == 1, "util_step stream left its step open");
  expect(bench.model.mem_known(kOutMem + 0x100000) && bench.model.mem_known(kOutMem + 0x110000),
         "util_step masters or copy unknown");
}

}  // namespace

int main() {
  conv_stream();
  malformed_stream();
  train_stream();
  util_stream();
  if (failures) {
    printf("FAIL model_check: %d checks failed\n", failures);
    return 1;
  }
  printf("PASS model_check\n");
  return 0;
}
