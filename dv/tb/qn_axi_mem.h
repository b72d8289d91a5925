// AXI4 subordinate memory model for Verilator harnesses
//
// Binding
//   QnAxiPort port = QN_AXI_BIND(model);
//   QnAxiMem mem(port, seed);
// Configuration
//   mem.config.read_latency, write_latency, latency_jitter
//   mem.config.ar_stall, r_gap, aw_stall, w_stall, b_gap, interleave
//   mem.add_error(base, size, QnAxiMem::SLVERR or DECERR, reads, writes)
//   mem.clear_errors()
// Per cycle
//   mem.sample(rst_n)   after settle with clk low
//   mem.drive(rst_n)    after the rising edge
// Backdoor
//   mem.write(addr, data, bytes), mem.read(addr, data, bytes)
//   mem.dut_written(addr), mem.clear_dut_written()
// Reporting
//   mem.idle(), mem.failed(), mem.violations(), mem.clear_violations()
//   mem.stats, mem.report()
//   mem.read_log (every accepted AR while config.log_reads is set)

#ifndef QN_AXI_MEM_H
#define QN_AXI_MEM_H

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

struct QnAxiPort {
  // read address
  uint8_t* arid;
  uint64_t* araddr;
  uint8_t* arlen;
  uint8_t* arsize;
  uint8_t* arburst;
  uint8_t* arvalid;
  uint8_t* arready;

  // read data
  uint8_t* rid;
  uint32_t* rdata;
  uint8_t* rresp;
  uint8_t* rlast;
  uint8_t* rvalid;
  uint8_t* rready;

  // write address
  uint8_t* awid;
  uint64_t* awaddr;
  uint8_t* awlen;
  uint8_t* awsize;
  uint8_t* awburst;
  uint8_t* awvalid;
  uint8_t* awready;

  // write data
  uint32_t* wdata;
  uint32_t* wstrb;
  uint8_t* wlast;
  uint8_t* wvalid;
  uint8_t* wready;

  // write response
  uint8_t* bid;
  uint8_t* bresp;
  uint8_t* bvalid;
  uint8_t* bready;
};

#define QN_AXI_BIND(m)                                                              \
  QnAxiPort {                                                                       \
    &(m)->axi_arid, &(m)->axi_araddr, &(m)->axi_arlen, &(m)->axi_arsize,            \
        &(m)->axi_arburst, &(m)->axi_arvalid, &(m)->axi_arready, &(m)->axi_rid,     \
        &(m)->axi_rdata[0], &(m)->axi_rresp, &(m)->axi_rlast, &(m)->axi_rvalid,     \
        &(m)->axi_rready, &(m)->axi_awid, &(m)->axi_awaddr, &(m)->axi_awlen,        \
        &(m)->axi_awsize, &(m)->axi_awburst, &(m)->axi_awvalid, &(m)->axi_awready,  \
        &(m)->axi_wdata[0], &(m)->axi_wstrb, &(m)->axi_wlast, &(m)->axi_wvalid,     \
        &(m)->axi_wready, &(m)->axi_bid, &(m)->axi_bresp, &(m)->axi_bvalid,         \
        &(m)->axi_bready                                                            \
  }

class QnAxiMem {
 public:
  static constexpr int BEAT_BYTES = 32;
  static constexpr int BEAT_WORDS = 8;
  static constexpr uint64_t PAGE_BYTES = 4096;
  static constexpr uint64_t ADDR_MASK = (1ull << 40) - 1;
  static constexpr uint8_t OKAY = 0;
  static constexpr uint8_t SLVERR = 2;
  static constexpr uint8_t DECERR = 3;

  // Stall and gap values are percentages of cycles.
  struct Config {
    int read_latency = 200;
    int write_latency = 200;
    int latency_jitter = 16;
    int ar_stall = 20;
    int r_gap = 20;
    int aw_stall = 20;
    int w_stall = 20;
    int b_gap = 20;
    int interleave = 50;
    int max_read_id = 32;
    int max_write_id = 0;
    int max_arlen = 7;
    int max_awlen = 7;
    bool check_bready = true;
    int bready_grace = 8;
    bool check_ring_boundary = true;
    int ring_id = 32;
    bool verbose = false;
    bool log_reads = false;
    size_t max_reports = 20;
  };

  // cycle counts the edges up to and including the one that accepted the AR
  struct ReadRecord {
    uint64_t cycle;
    int id;
    uint64_t addr;
    int len;
  };

  struct Stats {
    uint64_t ar_count = 0;
    uint64_t r_beats = 0;
    uint64_t aw_count = 0;
    uint64_t w_beats = 0;
    uint64_t b_count = 0;
    uint64_t ring_bursts = 0;
    uint64_t read_errors = 0;
    uint64_t write_errors = 0;
    uint64_t r_backpressure = 0;
    uint64_t ring_backpressure = 0;
    uint64_t interleaved_beats = 0;
    uint64_t bready_low = 0;
    uint64_t out_of_order_bursts = 0;
    int outstanding_reads = 0;
    int outstanding_writes = 0;
    int max_outstanding_reads = 0;
    int max_outstanding_writes = 0;
    int max_ids_in_flight = 0;
  };

  Config config;
  Stats stats;
  std::vector<ReadRecord> read_log;

  QnAxiMem(const QnAxiPort& port, uint64_t seed) : port_(port), rng_(seed) { reset(); }

  // error injection
  void add_error(uint64_t base, uint64_t size, uint8_t resp, bool reads, bool writes) {
    error_ranges_.push_back({base, base + size, resp, reads, writes});
  }
  void clear_errors() { error_ranges_.clear(); }

  // Drops every transaction in flight. Call while rst_n is low, together with the DUT.
  void reset() {
    reads_.clear();
    read_order_.clear();
    aw_queue_.clear();
    w_bursts_.clear();
    w_current_.clear();
    writes_.clear();
    r_active_ = false;
    r_presented_.reset();
    b_presented_.reset();
    last_r_id_ = -1;
    stats.outstanding_reads = 0;
    stats.outstanding_writes = 0;
    prev_ = Snapshot();
    drive_idle();
  }

  // backdoor
  void write(uint64_t addr, const void* data, size_t bytes) {
    const uint8_t* src = static_cast<const uint8_t*>(data);
    for (size_t i = 0; i < bytes; i++) byte_ref(addr + i) = src[i];
  }
  void read(uint64_t addr, void* data, size_t bytes) {
    uint8_t* dst = static_cast<uint8_t*>(data);
    for (size_t i = 0; i < bytes; i++) dst[i] = byte_at(addr + i);
  }
  void write32(uint64_t addr, uint32_t value) { write(addr, &value, 4); }
  uint32_t read32(uint64_t addr) {
    uint32_t value;
    read(addr, &value, 4);
    return value;
  }
  bool dut_written(uint64_t addr) const {
    auto it = pages_.find(addr / PAGE_BYTES);
    if (it == pages_.end()) return false;
    uint64_t off = addr % PAGE_BYTES;
    return (it->second->dut[off / 8] >> (off % 8)) & 1;
  }
  void clear_dut_written() {
    for (auto& page : pages_) memset(page.second->dut, 0, sizeof(page.second->dut));
  }
  template <typename F>
  void for_each_dut_written(F visit) const {
    for (auto& page : pages_) {
      for (uint64_t off = 0; off < PAGE_BYTES; off++)
        if ((page.second->dut[off / 8] >> (off % 8)) & 1) visit(page.first * PAGE_BYTES + off);
    }
  }

  // status
  bool idle() const {
    return reads_.empty() && aw_queue_.empty() && w_bursts_.empty() && w_current_.empty() &&
           writes_.empty() && !r_presented_ && !b_presented_;
  }
  bool failed() const { return !violations_.empty(); }
  void clear_violations() { violations_.clear(); }
  const std::vector<std::string>& violations() const { return violations_; }
  void violation(const std::string& text) {
    if (violations_.size() < config.max_reports)
      fprintf(stderr, "[axi %llu] %s\n", (unsigned long long)cycle_, text.c_str());
    violations_.push_back(text);
  }
  uint64_t cycle() const { return cycle_; }

  void report(FILE* out) const {
    fprintf(out,
            "axi: %llu AR (%llu ring), %llu R beats, %llu AW, %llu W beats, %llu B, "
            "max outstanding reads %d, writes %d, max IDs in flight %d, "
            "interleaved beats %llu, out-of-order bursts %llu, error responses %llu/%llu, "
            "BREADY low %llu cycles\n",
            (unsigned long long)stats.ar_count, (unsigned long long)stats.ring_bursts,
            (unsigned long long)stats.r_beats, (unsigned long long)stats.aw_count,
            (unsigned long long)stats.w_beats, (unsigned long long)stats.b_count,
            stats.max_outstanding_reads, stats.max_outstanding_writes, stats.max_ids_in_flight,
            (unsigned long long)stats.interleaved_beats,
            (unsigned long long)stats.out_of_order_bursts,
            (unsigned long long)stats.read_errors, (unsigned long long)stats.write_errors,
            (unsigned long long)stats.bready_low);
  }

  // Samples the manager outputs and the handshakes that complete at the coming edge.
  void sample(bool rst_n) {
    Snapshot now = capture();
    if (!rst_n) {
      if (now.arvalid || now.awvalid || now.wvalid || *port_.rready || *port_.bready)
        violation("output high during reset: ARVALID " + std::to_string(now.arvalid) +
                  " AWVALID " + std::to_string(now.awvalid) + " WVALID " +
                  std::to_string(now.wvalid) + " RREADY " + std::to_string(*port_.rready) +
                  " BREADY " + std::to_string(*port_.bready));
      prev_ = Snapshot();
      pending_ = Handshakes();
      since_reset_ = 0;
      return;
    }
    check_stable(now);

    // The block releases its reset through a synchronizer, so BREADY may rise a few cycles late.
    // Outside that window BREADY low counts as a violation only while a write is outstanding.
    if (since_reset_ < config.bready_grace) since_reset_++;
    if (since_reset_ >= config.bready_grace && !*port_.bready) {
      stats.bready_low++;
      if (config.check_bready && stats.outstanding_writes > 0)
        violation("BREADY low with a write outstanding");
    }
    pending_ = Handshakes();
    pending_.ar = now.arvalid && *port_.arready;
    pending_.aw = now.awvalid && *port_.awready;
    pending_.w = now.wvalid && *port_.wready;
    pending_.r = *port_.rvalid && *port_.rready;
    pending_.b = *port_.bvalid && *port_.bready;
    if (*port_.rvalid && !*port_.rready) {
      stats.r_backpressure++;
      if (*port_.rid == config.ring_id) stats.ring_backpressure++;
    }
    now.ar_done = pending_.ar;
    now.aw_done = pending_.aw;
    now.w_done = pending_.w;
    prev_ = now;
    latched_ = now;
  }

  // Applies the sampled handshakes and drives the subordinate outputs for the next cycle.
  void drive(bool rst_n) {
    cycle_++;
    if (!rst_n) {
      reset();
      return;
    }
    if (pending_.ar) accept_ar();
    if (pending_.aw) accept_aw();
    if (pending_.w) accept_w();
    if (pending_.r) retire_r();
    if (pending_.b) retire_b();
    pending_ = Handshakes();

    pair_writes();
    apply_due_writes();
    snapshot_due_reads();

    *port_.arready = !chance(config.ar_stall);
    *port_.awready = !chance(config.aw_stall);
    *port_.wready = !chance(config.w_stall);
    drive_r();
    drive_b();
  }

 private:
  struct Page {
    uint8_t data[PAGE_BYTES];
    uint8_t dut[PAGE_BYTES / 8];
  };

  struct ErrorRange {
    uint64_t lo;
    uint64_t hi;
    uint8_t resp;
    bool reads;
    bool writes;
  };

  struct ReadBurst {
    uint64_t serial;
    int id;
    uint64_t addr;
    int len;
    int beat;
    uint64_t ready_cycle;
    uint64_t snap_cycle;
    bool snapped;
    std::vector<uint8_t> data;
  };

  struct WriteBurst {
    uint64_t addr;
    int len;
    int id;
    uint64_t apply_cycle;
    uint64_t b_cycle;
    bool applied;
    uint8_t resp;
    std::vector<uint8_t> data;
  };

  struct Beat {
    int id;
    uint8_t resp;
    bool last;
    uint32_t data[BEAT_WORDS];
  };

  struct Snapshot {
    bool arvalid = false;
    int arid = 0;
    uint64_t araddr = 0;
    int arlen = 0, arsize = 0, arburst = 0;
    bool awvalid = false;
    int awid = 0;
    uint64_t awaddr = 0;
    int awlen = 0, awsize = 0, awburst = 0;
    bool wvalid = false;
    uint32_t wdata[BEAT_WORDS] = {};
    uint32_t wstrb = 0;
    bool wlast = false;
    bool ar_done = false, aw_done = false, w_done = false;
  };

  struct Handshakes {
    bool ar = false, aw = false, w = false, r = false, b = false;
  };

  QnAxiPort port_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t serial_ = 0;
  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
  std::vector<ErrorRange> error_ranges_;
  std::vector<std::string> violations_;

  std::unordered_map<int, std::deque<ReadBurst>> reads_;
  std::deque<uint64_t> read_order_;
  std::deque<WriteBurst> aw_queue_;
  std::deque<std::vector<uint8_t>> w_bursts_;
  std::vector<uint8_t> w_current_;
  std::deque<WriteBurst> writes_;
  bool r_active_ = false;
  std::unique_ptr<Beat> r_presented_;
  std::unique_ptr<WriteBurst> b_presented_;
  int last_r_id_ = -1;
  int since_reset_ = 0;

  Snapshot prev_;
  Snapshot latched_;
  Handshakes pending_;

  // sparse storage
  static uint8_t fill_byte(uint64_t addr) {
    uint64_t x = addr * 0x9E3779B97F4A7C15ull;
    x ^= x >> 29;
    return uint8_t(x >> 24);
  }
  Page& page(uint64_t addr) {
    uint64_t key = (addr & ADDR_MASK) / PAGE_BYTES;
    auto it = pages_.find(key);
    if (it != pages_.end()) return *it->second;
    auto fresh = std::make_unique<Page>();
    for (uint64_t i = 0; i < PAGE_BYTES; i++) fresh->data[i] = fill_byte(key * PAGE_BYTES + i);
    memset(fresh->dut, 0, sizeof(fresh->dut));
    Page& ref = *fresh;
    pages_[key] = std::move(fresh);
    return ref;
  }
  uint8_t& byte_ref(uint64_t addr) { return page(addr).data[(addr & ADDR_MASK) % PAGE_BYTES]; }
  uint8_t byte_at(uint64_t addr) const {
    auto it = pages_.find((addr & ADDR_MASK) / PAGE_BYTES);
    if (it == pages_.end()) return fill_byte(addr & ADDR_MASK);
    return it->second->data[(addr & ADDR_MASK) % PAGE_BYTES];
  }
  void dut_store(uint64_t addr, uint8_t value) {
    Page& p = page(addr);
    uint64_t off = (addr & ADDR_MASK) % PAGE_BYTES;
    p.data[off] = value;
    p.dut[off / 8] |= uint8_t(1u << (off % 8));
  }

  // random helpers
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }
  bool chance(int percent) { return percent > 0 && int(below(100)) < percent; }
  uint64_t jitter() { return config.latency_jitter > 0 ? below(config.latency_jitter + 1) : 0; }

  uint8_t error_for(uint64_t lo, uint64_t hi, bool is_read) const {
    for (const auto& range : error_ranges_) {
      if (is_read ? !range.reads : !range.writes) continue;
      if (lo < range.hi && range.lo < hi) return range.resp;
    }
    return OKAY;
  }

  static std::string hex(uint64_t v) {
    char buf[32];
    snprintf(buf, sizeof buf, "0x%llx", (unsigned long long)v);
    return buf;
  }

  Snapshot capture() const {
    Snapshot s;
    s.arvalid = *port_.arvalid;
    s.arid = *port_.arid;
    s.araddr = *port_.araddr & ADDR_MASK;
    s.arlen = *port_.arlen;
    s.arsize = *port_.arsize;
    s.arburst = *port_.arburst;
    s.awvalid = *port_.awvalid;
    s.awid = *port_.awid;
    s.awaddr = *port_.awaddr & ADDR_MASK;
    s.awlen = *port_.awlen;
    s.awsize = *port_.awsize;
    s.awburst = *port_.awburst;
    s.wvalid = *port_.wvalid;
    memcpy(s.wdata, port_.wdata, sizeof s.wdata);
    s.wstrb = *port_.wstrb;
    s.wlast = *port_.wlast;
    return s;
  }

  // valid and payload held until the handshake
  void check_stable(const Snapshot& now) {
    if (prev_.arvalid && !prev_.ar_done) {
      if (!now.arvalid)
        violation("ARVALID dropped before handshake");
      else if (now.arid != prev_.arid || now.araddr != prev_.araddr || now.arlen != prev_.arlen ||
               now.arsize != prev_.arsize || now.arburst != prev_.arburst)
        violation("AR payload changed before handshake at " + hex(prev_.araddr));
    }
    if (prev_.awvalid && !prev_.aw_done) {
      if (!now.awvalid)
        violation("AWVALID dropped before handshake");
      else if (now.awid != prev_.awid || now.awaddr != prev_.awaddr || now.awlen != prev_.awlen ||
               now.awsize != prev_.awsize || now.awburst != prev_.awburst)
        violation("AW payload changed before handshake at " + hex(prev_.awaddr));
    }
    if (prev_.wvalid && !prev_.w_done) {
      if (!now.wvalid)
        violation("WVALID dropped before handshake");
      else if (memcmp(now.wdata, prev_.wdata, sizeof now.wdata) || now.wstrb != prev_.wstrb ||
               now.wlast != prev_.wlast)
        violation("W payload changed before handshake");
    }
  }

  void check_burst(const char* channel, int id, int max_id, uint64_t addr, int len, int size,
                   int burst, int max_len) {
    std::string where = std::string(channel) + " id " + std::to_string(id) + " addr " + hex(addr);
    if (id > max_id) violation(where + ": ID out of range");
    if (len > max_len) violation(where + ": LEN " + std::to_string(len) + " too long");
    if (size != 5) violation(where + ": SIZE " + std::to_string(size) + " not 5");
    if (burst != 1) violation(where + ": BURST " + std::to_string(burst) + " not INCR");
    if (addr % BEAT_BYTES) violation(where + ": address not beat aligned");
    uint64_t end = addr + uint64_t(len + 1) * BEAT_BYTES;
    if ((addr / PAGE_BYTES) != ((end - 1) / PAGE_BYTES)) violation(where + ": crosses 4 KiB");
    if (end - 1 > ADDR_MASK) violation(where + ": passes the top of memory");
  }

  void drive_idle() {
    *port_.arready = 0;
    *port_.rvalid = 0;
    *port_.rid = 0;
    *port_.rresp = 0;
    *port_.rlast = 0;
    for (int i = 0; i < BEAT_WORDS; i++) port_.rdata[i] = 0;
    *port_.awready = 0;
    *port_.wready = 0;
    *port_.bvalid = 0;
    *port_.bid = 0;
    *port_.bresp = 0;
  }

  // read side
  void accept_ar() {
    const Snapshot& s = latched_;
    check_burst("AR", s.arid, config.max_read_id, s.araddr, s.arlen, s.arsize, s.arburst,
                config.max_arlen);
    if (config.check_ring_boundary && s.arid == config.ring_id) {
      uint64_t end = s.araddr + uint64_t(s.arlen + 1) * BEAT_BYTES;
      if (s.araddr / 256 != (end - 1) / 256)
        violation("ring fetch at " + hex(s.araddr) + " crosses 256 bytes");
    }
    ReadBurst burst;
    burst.serial = serial_++;
    burst.id = s.arid;
    burst.addr = s.araddr;
    burst.len = s.arlen;
    burst.beat = 0;
    burst.ready_cycle = cycle_ + config.read_latency + jitter();
    burst.snap_cycle = cycle_ + below(burst.ready_cycle - cycle_ + 1);
    burst.snapped = false;
    reads_[s.arid].push_back(std::move(burst));
    read_order_.push_back(reads_[s.arid].back().serial);
    stats.ar_count++;
    if (s.arid == config.ring_id) stats.ring_bursts++;
    if (config.log_reads) read_log.push_back({cycle_, s.arid, s.araddr, s.arlen});
    stats.outstanding_reads++;
    if (stats.outstanding_reads > stats.max_outstanding_reads)
      stats.max_outstanding_reads = stats.outstanding_reads;
    int ids = 0;
    for (auto& entry : reads_)
      if (!entry.second.empty()) ids++;
    if (ids > stats.max_ids_in_flight) stats.max_ids_in_flight = ids;
    if (config.verbose)
      printf("[axi %llu] AR id %d addr %s len %d\n", (unsigned long long)cycle_, s.arid,
             hex(s.araddr).c_str(), s.arlen);
  }

  void snap(ReadBurst& burst) {
    burst.data.resize(size_t(burst.len + 1) * BEAT_BYTES);
    for (size_t i = 0; i < burst.data.size(); i++) burst.data[i] = byte_at(burst.addr + i);
    burst.snapped = true;
  }

  // Read data is taken at a random cycle between AR and the first beat, and a write lands at a
  // random cycle between its last W beat and its B. Any legal memory may do either, so a read
  // that races an unfinished write to the same bytes gives a mismatch sooner or later.
  void snapshot_due_reads() {
    for (auto& entry : reads_)
      for (auto& burst : entry.second)
        if (!burst.snapped && burst.snap_cycle <= cycle_) snap(burst);
  }

  void drive_r() {
    if (r_presented_) return;
    *port_.rvalid = 0;
    *port_.rlast = 0;
    if (chance(config.r_gap)) return;
    std::vector<int> ready_ids;
    for (auto& entry : reads_)
      if (!entry.second.empty() && entry.second.front().ready_cycle <= cycle_)
        ready_ids.push_back(entry.first);
    if (ready_ids.empty()) return;
    int id = ready_ids[below(ready_ids.size())];
    if (last_r_id_ >= 0 && !chance(config.interleave)) {
      for (int candidate : ready_ids)
        if (candidate == last_r_id_) id = candidate;
    }
    ReadBurst& burst = reads_[id].front();
    if (!burst.snapped) snap(burst);
    if (burst.beat == 0 && read_order_.front() != burst.serial) stats.out_of_order_bursts++;
    if (last_r_id_ >= 0 && id != last_r_id_ && r_active_) stats.interleaved_beats++;
    auto beat = std::make_unique<Beat>();
    beat->id = id;
    uint64_t beat_addr = burst.addr + uint64_t(burst.beat) * BEAT_BYTES;
    beat->resp = error_for(beat_addr, beat_addr + BEAT_BYTES, true);
    beat->last = burst.beat == burst.len;
    memcpy(beat->data, &burst.data[size_t(burst.beat) * BEAT_BYTES], BEAT_BYTES);
    *port_.rvalid = 1;
    *port_.rid = uint8_t(id);
    *port_.rresp = beat->resp;
    *port_.rlast = beat->last;
    for (int i = 0; i < BEAT_WORDS; i++) port_.rdata[i] = beat->data[i];
    r_presented_ = std::move(beat);
  }

  void retire_r() {
    if (!r_presented_) {
      violation("R handshake without a presented beat");
      return;
    }
    int id = r_presented_->id;
    ReadBurst& burst = reads_[id].front();
    if (r_presented_->resp != OKAY) stats.read_errors++;
    stats.r_beats++;
    last_r_id_ = id;
    r_active_ = !r_presented_->last;
    burst.beat++;
    if (r_presented_->last) {
      for (auto it = read_order_.begin(); it != read_order_.end(); ++it)
        if (*it == burst.serial) {
          read_order_.erase(it);
          break;
        }
      reads_[id].pop_front();
      if (reads_[id].empty()) reads_.erase(id);
      stats.outstanding_reads--;
    }
    r_presented_.reset();
    *port_.rvalid = 0;
    *port_.rlast = 0;
  }

  // write side
  void accept_aw() {
    const Snapshot& s = latched_;
    check_burst("AW", s.awid, config.max_write_id, s.awaddr, s.awlen, s.awsize, s.awburst,
                config.max_awlen);
    WriteBurst burst;
    burst.addr = s.awaddr;
    burst.len = s.awlen;
    burst.id = s.awid;
    burst.apply_cycle = 0;
    burst.b_cycle = 0;
    burst.applied = false;
    burst.resp = OKAY;
    aw_queue_.push_back(std::move(burst));
    stats.aw_count++;
    stats.outstanding_writes++;
    if (stats.outstanding_writes > stats.max_outstanding_writes)
      stats.max_outstanding_writes = stats.outstanding_writes;
    if (config.verbose)
      printf("[axi %llu] AW addr %s len %d\n", (unsigned long long)cycle_, hex(s.awaddr).c_str(),
             s.awlen);
  }

  void accept_w() {
    const Snapshot& s = latched_;
    if (s.wstrb != 0xFFFFFFFFu) violation("WSTRB " + hex(s.wstrb) + " not all ones");
    const uint8_t* bytes = reinterpret_cast<const uint8_t*>(s.wdata);
    w_current_.insert(w_current_.end(), bytes, bytes + BEAT_BYTES);
    stats.w_beats++;

    // W may run ahead of AW, so the length check waits for the matching AW when needed.
    size_t burst_index = w_bursts_.size();
    int beats = int(w_current_.size() / BEAT_BYTES);
    if (burst_index < aw_queue_.size()) {
      int len = aw_queue_[burst_index].len;
      if (s.wlast && beats != len + 1)
        violation("WLAST on beat " + std::to_string(beats) + " of a " + std::to_string(len + 1) +
                  "-beat burst");
      if (!s.wlast && beats >= len + 1)
        violation("WLAST missing on the last beat of a " + std::to_string(len + 1) +
                  "-beat burst");
    } else if (beats > 8) {
      violation("W burst longer than 8 beats");
    }
    if (s.wlast || beats >= 256) {
      w_bursts_.push_back(std::move(w_current_));
      w_current_.clear();
    }
  }

  void pair_writes() {
    while (!aw_queue_.empty() && !w_bursts_.empty()) {
      WriteBurst burst = std::move(aw_queue_.front());
      aw_queue_.pop_front();
      burst.data = std::move(w_bursts_.front());
      w_bursts_.pop_front();
      size_t expected = size_t(burst.len + 1) * BEAT_BYTES;
      if (burst.data.size() != expected) burst.data.resize(expected, 0);
      uint64_t end = burst.addr + expected;
      burst.resp = error_for(burst.addr, end, false);
      burst.b_cycle = cycle_ + config.write_latency + jitter();
      burst.apply_cycle = cycle_ + below(burst.b_cycle - cycle_ + 1);
      writes_.push_back(std::move(burst));
    }
  }

  void apply(WriteBurst& burst) {
    if (burst.applied) return;
    burst.applied = true;
    if (burst.resp != OKAY) return;
    for (size_t i = 0; i < burst.data.size(); i++) dut_store(burst.addr + i, burst.data[i]);
  }

  // AXI keeps writes of one ID in order, so an earlier overlapping burst of the same ID lands
  // first even when its own random apply cycle is later.
  void apply_in_order(size_t index) {
    WriteBurst& burst = writes_[index];
    if (burst.applied) return;
    uint64_t end = burst.addr + burst.data.size();
    for (size_t earlier = 0; earlier < index; earlier++) {
      const WriteBurst& other = writes_[earlier];
      if (other.applied || other.id != burst.id) continue;
      if (other.addr < end && burst.addr < other.addr + other.data.size()) apply_in_order(earlier);
    }
    apply(burst);
  }

  void apply_due_writes() {
    for (size_t i = 0; i < writes_.size(); i++)
      if (writes_[i].apply_cycle <= cycle_) apply_in_order(i);
  }

  void drive_b() {
    if (b_presented_) return;
    *port_.bvalid = 0;
    if (writes_.empty() || writes_.front().b_cycle > cycle_ || chance(config.b_gap)) return;
    b_presented_ = std::make_unique<WriteBurst>(std::move(writes_.front()));
    writes_.pop_front();
    apply(*b_presented_);
    *port_.bvalid = 1;
    *port_.bid = uint8_t(b_presented_->id);
    *port_.bresp = b_presented_->resp;
  }

  void retire_b() {
    if (!b_presented_) {
      violation("B handshake without a presented response");
      return;
    }
    if (b_presented_->resp != OKAY) stats.write_errors++;
    stats.b_count++;
    stats.outstanding_writes--;
    b_presented_.reset();
    *port_.bvalid = 0;
  }
};

#endif
