// Malformed commands with the error they must record

#ifndef QN_CASES_H
#define QN_CASES_H

#include <cstdint>
#include <string>
#include <vector>

#include "qn_ring.h"

namespace errors {

constexpr uint64_t kRing = 0x4000000000ull;
constexpr uint64_t kSource = 0x0051000000ull;
constexpr uint64_t kSourceB = 0x0051010000ull;
constexpr uint64_t kMasters = 0x0051020000ull;
constexpr uint64_t kWitness = 0x0052000000ull;
constexpr uint64_t kWitnessBytes = 0x100000;
constexpr uint64_t kRecords = 0x0053000000ull;
constexpr uint32_t kSpA = 0;
constexpr uint32_t kSpB = 64;
constexpr uint32_t kSpMaster = 6144;
constexpr uint64_t kTop = 1ull << 40;

struct MalformedCase {
  std::string name;
  std::vector<QnCmd> cmds;
  uint32_t bad_offset;
  uint32_t cause;
  bool pending;
};

inline QnCmd raw_opcode(uint32_t op) {
  QnCmd cmd = qn_load(QN_FMT_BF16, kSpA, kSourceB, 4);
  return cmd.set(QN_F_OP, op);
}

// one rule at a time, outside a step
inline std::vector<MalformedCase> malformed_cases() {
  std::vector<MalformedCase> cases;
  cases.push_back({"opcode 0x05", {raw_opcode(0x05)}, 0, QN_CAUSE_OPCODE, true});
  cases.push_back({"opcode 0xff", {raw_opcode(0xFF)}, 0, QN_CAUSE_OPCODE, true});
  cases.push_back({"opcode 0x2e", {raw_opcode(0x2E)}, 0, QN_CAUSE_OPCODE, true});
  cases.push_back({"load past the data region", {qn_load(QN_FMT_BF16, 6100, kSourceB, 64)}, 0,
      QN_CAUSE_SPAD_EXTENT, true});
  cases.push_back({"vector operand in the master region",
      {qn_relu({kSpMaster, false}, {kSpA, false}, 1, 1, 16)}, 0, QN_CAUSE_SPAD_EXTENT, true});
  cases.push_back({"conv output past the data region",
      {qn_conv_fwd(0xF, 1, false, kSpA, kSpB, 5800, 16, 16, 32, 32, 3)}, 0,
      QN_CAUSE_SPAD_EXTENT, true});
  cases.push_back({"load past the top of memory", {qn_load(QN_FMT_BF16, kSpA, kTop - 32, 2)}, 0,
      QN_CAUSE_MEM_EXTENT, true});
  cases.push_back({"store rows past the top of memory",
      {qn_dma(QN_OP_STORE, 0, kSpA, kTop - 64, 1, 3, 1, 1, 0, 1, 0)}, 0,
      QN_CAUSE_MEM_EXTENT, true});
  cases.push_back({"kernel larger than the map",
      {qn_conv_fwd(0, 0, false, kSpB, kSpB + 16, kSpA, 1, 1, 3, 3, 5)}, 0, QN_CAUSE_KERNEL,
      true});
  cases.push_back({"LOAD_CVT at 32 bytes", {qn_load_cvt(kSpA, kSourceB + 32, 2)}, 0, QN_CAUSE_ALIGN,
      true});
  cases.push_back({"STORE_CVT with odd row stride",
      {qn_dma(QN_OP_STORE_CVT, 0, kSpA, kWitness + 0xF0000, 1, 2, 1, 3, 0, 1, 0)}, 0,
      QN_CAUSE_ALIGN, true});
  cases.push_back({"FMT 3", {qn_load(3, kSpA, kSourceB, 4)}, 0, QN_CAUSE_FIELD, true});
  cases.push_back({"LOAD_CVT to FP32",
      {qn_dma(QN_OP_LOAD_CVT, QN_FMT_FP32, kSpA, kSourceB, 2, 1, 1, 0, 0, 0, 0)}, 0,
      QN_CAUSE_FIELD, true});
  cases.push_back({"BF16 load into the masters", {qn_load(QN_FMT_BF16, kSpMaster, kSourceB, 2)}, 0,
      QN_CAUSE_FIELD, true});
  cases.push_back({"LOAD_CVT into the masters", {qn_load_cvt(kSpMaster, kSourceB, 1)}, 0,
      QN_CAUSE_FIELD, true});
  cases.push_back({"padding wider than K-1",
      {qn_conv_fwd(0xF, 3, false, kSpB, kSpB + 32, kSpA, 1, 1, 4, 16, 3)}, 0,
      QN_CAUSE_FIELD, true});
  cases.push_back({"output 65 columns wide",
      {qn_conv_fwd(QN_EDGE_LEFT | QN_EDGE_RIGHT, 1, false, kSpB, kSpB + 32, kSpA, 1, 1, 2,
                   64, 2)},
      0, QN_CAUSE_FIELD, true});
  cases.push_back({"FC_BWD with 17 neurons",
      {qn_fc_bwd(true, kSpB, kSpB + 40, kSpA, false, 1, 16, 17)}, 0, QN_CAUSE_FIELD, true});
  cases.push_back({"ACC without FP32", {qn_fc_fwd(false, kSpB, kSpB + 40, kSpA, true, 1, 16, 4)}, 0,
      QN_CAUSE_FIELD, true});
  cases.push_back({"MAXPOOL with odd H",
      {qn_maxpool({kSpB, false}, {kSpB + 40, false}, {kSpA, false}, 1, 3, 16)}, 0,
      QN_CAUSE_FIELD, true});
  cases.push_back({"lowest code wins", {qn_load(3, 6100, kSourceB, 64)}, 0, QN_CAUSE_SPAD_EXTENT,
      true});
  cases.push_back({"COMMIT outside a step", {qn_commit(kSpB, 1)}, 0, QN_CAUSE_COMMIT_NOSTEP, true});
  return cases;
}

}  // namespace errors

#endif
