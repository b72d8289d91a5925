// Self-test of the AXI memory model and the command builders against a C++ manager

#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "qn_axi_mem.h"
#include "qn_ring.h"

namespace {

struct Pins {
  uint8_t axi_arid = 0;
  uint64_t axi_araddr = 0;
  uint8_t axi_arlen = 0, axi_arsize = 0, axi_arburst = 0, axi_arvalid = 0, axi_arready = 0;
  uint8_t axi_rid = 0;
  uint32_t axi_rdata[8] = {};
  uint8_t axi_rresp = 0, axi_rlast = 0, axi_rvalid = 0, axi_rready = 0;
  uint8_t axi_awid = 0;
  uint64_t axi_awaddr = 0;
  uint8_t axi_awlen = 0, axi_awsize = 0, axi_awburst = 0, axi_awvalid = 0, axi_awready = 0;
  uint32_t axi_wdata[8] = {};
  uint32_t axi_wstrb = 0;
  uint8_t axi_wlast = 0, axi_wvalid = 0, axi_wready = 0;
  uint8_t axi_bid = 0, axi_bresp = 0, axi_bvalid = 0, axi_bready = 0;
};

struct Request {
  int id;
  uint64_t addr;
  int len;
};

int failures = 0;

void expect(bool ok, const std::string& what) {
  if (!ok) {
    printf("FAIL selftest: %s\n", what.c_str());
    failures++;
  }
}

// A simple manager with one AR and one AW/W stream, random valid gaps and RREADY stalls.
class Manager {
 public:
  Manager(Pins& pins, QnAxiMem& mem, uint64_t seed) : pins_(pins), mem_(mem), rng_(seed) {}

  std::deque<Request> ar_todo;
  std::deque<Request> aw_todo;
  std::map<uint64_t, uint8_t> shadow;
  std::map<int, std::deque<Request>> reads_open;
  std::vector<std::string> errors;
  std::vector<uint8_t> seen_resp;
  int writes_open = 0;
  int reads_done = 0;
  int w_strb_fault_at = -1;

  void cycle() {
    pins_.axi_bready = 1;
    mem_.sample(true);
    bool ar = pins_.axi_arvalid && pins_.axi_arready;
    bool aw = pins_.axi_awvalid && pins_.axi_awready;
    bool w = pins_.axi_wvalid && pins_.axi_wready;
    bool r = pins_.axi_rvalid && pins_.axi_rready;
    bool b = pins_.axi_bvalid && pins_.axi_bready;
    uint8_t rid = pins_.axi_rid;
    uint32_t rdata[8];
    memcpy(rdata, pins_.axi_rdata, sizeof rdata);
    uint8_t rlast = pins_.axi_rlast;
    uint8_t rresp = pins_.axi_rresp;
    uint8_t bresp = pins_.axi_bresp;
    mem_.drive(true);

    if (ar) {
      reads_open[ar_todo.front().id].push_back(ar_todo.front());
      ar_todo.pop_front();
      pins_.axi_arvalid = 0;
    }
    if (!pins_.axi_arvalid && !ar_todo.empty() && rng_() % 4) {
      const Request& q = ar_todo.front();
      pins_.axi_arvalid = 1;
      pins_.axi_arid = uint8_t(q.id);
      pins_.axi_araddr = q.addr;
      pins_.axi_arlen = uint8_t(q.len);
      pins_.axi_arsize = 5;
      pins_.axi_arburst = 1;
    }

    if (r) read_beat(rid, rdata, rlast, rresp);
    pins_.axi_rready = rng_() % 5 != 0;

    if (aw) {
      pins_.axi_awvalid = 0;
      w_queue_.push_back(aw_todo.front());
      aw_todo.pop_front();
      writes_open++;
    }
    if (!pins_.axi_awvalid && !aw_todo.empty() && rng_() % 3) {
      const Request& q = aw_todo.front();
      pins_.axi_awvalid = 1;
      pins_.axi_awid = 0;
      pins_.axi_awaddr = q.addr;
      pins_.axi_awlen = uint8_t(q.len);
      pins_.axi_awsize = 5;
      pins_.axi_awburst = 1;
    }
    if (w) {
      pins_.axi_wvalid = 0;
      if (++w_beat_ > w_queue_.front().len) {
        w_beat_ = 0;
        w_queue_.pop_front();
      }
    }
    if (!pins_.axi_wvalid && !w_queue_.empty() && rng_() % 3) {
      const Request& q = w_queue_.front();
      uint64_t base = q.addr + uint64_t(w_beat_) * 32;
      for (int i = 0; i < 32; i++) {
        uint8_t value = uint8_t(rng_());
        reinterpret_cast<uint8_t*>(pins_.axi_wdata)[i] = value;
        shadow[base + i] = value;
      }
      pins_.axi_wstrb = w_strb_fault_at == int(mem_.stats.w_beats) ? 0xFFFF0000u : 0xFFFFFFFFu;
      pins_.axi_wlast = w_beat_ == q.len;
      pins_.axi_wvalid = 1;
    }
    if (b) {
      writes_open--;
      seen_resp.push_back(bresp);
    }
  }

 private:
  Pins& pins_;
  QnAxiMem& mem_;
  std::mt19937_64 rng_;
  std::deque<Request> w_queue_;
  int w_beat_ = 0;
  std::map<int, int> r_beat_;

  void read_beat(int id, const uint32_t* data, bool last, uint8_t resp) {
    auto& open = reads_open[id];
    if (open.empty()) {
      errors.push_back("beat for an ID with nothing open");
      return;
    }
    const Request& q = open.front();
    int beat = r_beat_[id]++;
    seen_resp.push_back(resp);
    const uint8_t* bytes = reinterpret_cast<const uint8_t*>(data);
    for (int i = 0; i < 32; i++) {
      uint64_t addr = q.addr + uint64_t(beat) * 32 + i;
      auto it = shadow.find(addr);
      if (resp == QnAxiMem::OKAY && it != shadow.end() && it->second != bytes[i]) {
        errors.push_back("data mismatch at " + std::to_string(addr));
        break;
      }
    }
    if (last != (beat == q.len)) errors.push_back("RLAST misplaced");
    if (last) {
      r_beat_[id] = 0;
      open.pop_front();
      reads_done++;
    }
  }
};

bool run_until(Manager& manager, QnAxiMem& mem, int limit) {
  for (int i = 0; i < limit; i++) {
    manager.cycle();
    if (manager.ar_todo.empty() && manager.aw_todo.empty() && mem.idle() &&
        manager.writes_open == 0)
      return true;
  }
  return false;
}

void traffic_test() {
  Pins pins;
  QnAxiMem mem(QN_AXI_BIND(&pins), 11);
  mem.config.read_latency = 30;
  mem.config.write_latency = 30;
  mem.config.check_ring_boundary = false;
  Manager manager(pins, mem, 12);
  std::mt19937_64 rng(13);

  std::vector<Request> bursts;
  for (int i = 0; i < 200; i++) {
    int len = int(rng() % 8);
    uint64_t page = 0x1000000000ull + (rng() % 64) * 4096;
    uint64_t offset = (rng() % (128 - len)) * 32;
    bursts.push_back({0, page + offset, len});
  }
  for (const auto& q : bursts) manager.aw_todo.push_back(q);
  expect(run_until(manager, mem, 200000), "writes did not drain");
  for (const auto& q : bursts) manager.ar_todo.push_back({int(rng() % 33), q.addr, q.len});
  expect(run_until(manager, mem, 200000), "reads did not drain");
  expect(manager.reads_done == 200, "not every read completed");
  for (const auto& e : manager.errors) expect(false, e);
  expect(!mem.failed(), "clean traffic flagged a violation");
  expect(mem.stats.max_outstanding_reads > 4, "reads were not overlapped");
  expect(mem.stats.interleaved_beats > 0, "no interleaving across IDs");
  expect(mem.stats.out_of_order_bursts > 0, "no out-of-order completion");

  uint8_t byte;
  mem.read(bursts[0].addr, &byte, 1);
  expect(byte == manager.shadow[bursts[0].addr], "backdoor read differs from written data");
  expect(mem.dut_written(bursts[0].addr), "written byte not marked");
  expect(!mem.dut_written(0x10), "unwritten byte marked");
  mem.report(stdout);
}

void error_test() {
  Pins pins;
  QnAxiMem mem(QN_AXI_BIND(&pins), 21);
  mem.config.read_latency = 5;
  mem.config.write_latency = 5;
  mem.add_error(0x2040, 0x20, QnAxiMem::SLVERR, true, false);
  mem.add_error(0x3000, 0x1000, QnAxiMem::DECERR, false, true);
  Manager manager(pins, mem, 22);
  manager.ar_todo.push_back({3, 0x2000, 3});
  expect(run_until(manager, mem, 10000), "error reads did not drain");
  std::vector<uint8_t> want = {0, 0, 2, 0};
  expect(manager.seen_resp == want, "SLVERR not on the third beat only");
  manager.seen_resp.clear();
  manager.aw_todo.push_back({0, 0x3020, 1});
  manager.aw_todo.push_back({0, 0x4000, 0});
  expect(run_until(manager, mem, 10000), "error writes did not drain");
  want = {3, 0};
  expect(manager.seen_resp == want, "DECERR not on the first write only");
  expect(!mem.dut_written(0x3020), "failed write landed in memory");
  expect(!mem.failed(), "error traffic flagged a violation");
}

// Writes of one ID to overlapping addresses must land in issue order, whatever their latency.
void write_order_test() {
  Pins pins;
  QnAxiMem mem(QN_AXI_BIND(&pins), 81);
  mem.config.write_latency = 40;
  mem.config.latency_jitter = 200;
  Manager manager(pins, mem, 82);
  std::mt19937_64 rng(83);
  for (int i = 0; i < 300; i++) {
    int len = int(rng() % 4);
    manager.aw_todo.push_back({0, 0x8000 + (rng() % 8) * 32, len});
  }
  expect(run_until(manager, mem, 400000), "overlapping writes did not drain");

  int wrong = 0;
  for (const auto& entry : manager.shadow) {
    uint8_t byte;
    mem.read(entry.first, &byte, 1);
    wrong += byte != entry.second;
  }
  expect(wrong == 0, std::to_string(wrong) + " bytes hold an older write");
  expect(!mem.failed(), "overlapping traffic flagged a violation");
}

// Each case breaks one rule and must be reported.
void violation_test() {
  struct Case {
    const char* name;
    int arsize, arburst, arlen, arid;
    uint64_t araddr;
  };
  const Case cases[] = {
      {"ARSIZE 4", 4, 1, 0, 0, 0x1000},   {"FIXED burst", 5, 0, 0, 0, 0x1000},
      {"ARLEN 8", 5, 1, 8, 0, 0x1000},    {"ID 33", 5, 1, 0, 33, 0x1000},
      {"4 KiB crossing", 5, 1, 3, 0, 0x1fc0}, {"ring 256 B crossing", 5, 1, 1, 32, 0x10e0},
      {"unaligned", 5, 1, 0, 0, 0x1010},
  };
  for (const auto& c : cases) {
    Pins pins;
    QnAxiMem mem(QN_AXI_BIND(&pins), 31);
    Manager manager(pins, mem, 32);
    mem.config.max_reports = 0;
    pins.axi_arvalid = 1;
    pins.axi_arsize = uint8_t(c.arsize);
    pins.axi_arburst = uint8_t(c.arburst);
    pins.axi_arlen = uint8_t(c.arlen);
    pins.axi_arid = uint8_t(c.arid);
    pins.axi_araddr = c.araddr;
    for (int i = 0; i < 50 && !mem.failed(); i++) {
      pins.axi_bready = 1;
      mem.sample(true);
      mem.drive(true);
    }
    expect(mem.failed(), std::string("missed ") + c.name);
  }

  {
    Pins pins;
    QnAxiMem mem(QN_AXI_BIND(&pins), 41);
    mem.config.max_reports = 0;
    mem.config.ar_stall = 100;
    pins.axi_bready = 1;
    pins.axi_arvalid = 1;
    pins.axi_arsize = 5;
    pins.axi_arburst = 1;
    pins.axi_araddr = 0x1000;
    mem.sample(true);
    mem.drive(true);
    pins.axi_araddr = 0x1020;
    mem.sample(true);
    expect(mem.failed(), "missed AR payload change");
  }

  {
    Pins pins;
    QnAxiMem mem(QN_AXI_BIND(&pins), 51);
    mem.config.max_reports = 0;
    Manager manager(pins, mem, 52);
    manager.w_strb_fault_at = 1;
    manager.aw_todo.push_back({0, 0x5000, 3});
    run_until(manager, mem, 10000);
    expect(mem.failed(), "missed partial WSTRB");
  }

  {
    Pins pins;
    QnAxiMem mem(QN_AXI_BIND(&pins), 61);
    mem.config.max_reports = 0;
    pins.axi_bready = 1;
    pins.axi_awvalid = 1;
    pins.axi_awsize = 5;
    pins.axi_awburst = 1;
    pins.axi_awlen = 1;
    pins.axi_awaddr = 0x6000;
    pins.axi_wvalid = 1;
    pins.axi_wstrb = 0xFFFFFFFFu;
    pins.axi_wlast = 1;
    for (int i = 0; i < 50 && !mem.failed(); i++) {
      mem.sample(true);
      mem.drive(true);
    }
    expect(mem.failed(), "missed early WLAST");
  }

  {
    Pins pins;
    QnAxiMem mem(QN_AXI_BIND(&pins), 71);
    mem.config.max_reports = 0;
    pins.axi_arvalid = 1;
    mem.sample(false);
    expect(mem.failed(), "missed ARVALID during reset");
  }
}

void ring_test() {
  QnCmd load = qn_dma(QN_OP_LOAD_CVT, QN_FMT_BF16, 0x123, 0x2345678940ull, 3, 9, 2, 12, 400, 4,
                      40);
  expect(load.get(QN_F_OP) == QN_OP_LOAD_CVT, "opcode field");
  expect(load.get(QN_F_DMA_SPAD) == 0x123, "SPAD field");
  expect(load.get(QN_F_DMA_MEM) == (0x2345678940ull >> 5), "MEM field");
  expect(load.get(QN_F_DMA_LEN0) == 2 && load.get(QN_F_DMA_LEN1) == 8 &&
             load.get(QN_F_DMA_LEN2) == 1,
         "length fields hold the value less one");
  expect(load.get(QN_F_DMA_MSTR1) == 12 && load.get(QN_F_DMA_MSTR2) == 400, "memory strides");
  expect(load.get(QN_F_DMA_SSTR1) == 4 && load.get(QN_F_DMA_SSTR2) == 40, "spad strides");

  QnCmd conv = qn_conv(QN_OP_CONV_FWD, QN_EDGE_TOP | QN_EDGE_LEFT, 1, true, 10, 20, 30, false,
                       16, 16, 9, 32, 3);
  expect(conv.get(QN_F_CONV_CIN) == 15 && conv.get(QN_F_CONV_COUT) == 15, "channel fields");
  expect(conv.get(QN_F_CONV_H) == 8 && conv.get(QN_F_CONV_W) == 31 &&
             conv.get(QN_F_CONV_K) == 2,
         "map fields");
  expect(conv.get(QN_F_ARR_C) == 30 && conv.get(QN_F_ARR_FP32) == 1, "output fields");

  QnCmd vec = qn_vec(QN_OP_MSE_GRAD, false, true, true, 1, 2, 3, 16, 8, 32, 0x3f800000u);
  expect(vec.get(QN_F_VEC_IMM) == 0x3f800000u && vec.get(QN_F_VEC_CH) == 15, "vector fields");
  expect(vec.get(QN_F_VEC_B_FP32) == 1 && vec.get(QN_F_VEC_A_FP32) == 0, "vector formats");

  QnCmd entry = qn_table_entry(100, 6200, 200, 4096, 0x3c23d70au);
  expect(entry.get(QN_F_TAB_COUNT) == 4096 && entry.get(QN_F_TAB_MASTER) == 6200,
         "table entry fields");

  // two commands per beat, command 2k in the low half
  uint8_t bytes[16];
  conv.bytes(bytes);
  expect(bytes[0] == QN_OP_CONV_FWD, "byte 0 holds the opcode");
}

}  // namespace

int main() {
  traffic_test();
  error_test();
  write_order_test();
  violation_test();
  ring_test();
  if (failures) {
    printf("FAIL selftest: %d checks failed\n", failures);
    return 1;
  }
  printf("PASS selftest\n");
  return 0;
}
