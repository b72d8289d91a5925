// APB requester for Verilator harnesses

#ifndef QN_APB_H
#define QN_APB_H

#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

struct QnApbPort {
  uint16_t* paddr;
  uint8_t* psel;
  uint8_t* penable;
  uint8_t* pwrite;
  uint32_t* pwdata;
  uint32_t* prdata;
  uint8_t* pready;
  uint8_t* pslverr;
};

#define QN_APB_BIND(m)                                                                   \
  QnApbPort {                                                                            \
    &(m)->apb_paddr, &(m)->apb_psel, &(m)->apb_penable, &(m)->apb_pwrite,                \
        &(m)->apb_pwdata, &(m)->apb_prdata, &(m)->apb_pready, &(m)->apb_pslverr          \
  }

class QnApb {
 public:
  // settle evaluates the model with the clock low; tick runs one full clock cycle.
  QnApb(const QnApbPort& port, std::function<void()> settle, std::function<void()> tick)
      : port_(port), settle_(std::move(settle)), tick_(std::move(tick)) {
    idle();
  }

  // The block has no wait states, so PREADY low in the access phase is an error unless
  // allow_wait is set. Wait cycles are counted either way.
  int max_wait = 8;
  bool allow_wait = false;
  uint64_t wait_cycles = 0;

  void idle() {
    *port_.psel = 0;
    *port_.penable = 0;
    *port_.pwrite = 0;
    *port_.paddr = 0;
    *port_.pwdata = 0;
  }

  // Setup and access phase, with the next transfer starting right behind.
  static constexpr int kTransferCycles = 2;

  // Returns PRDATA and reports PSLVERR through slverr, both taken in the access phase. The block
  // captures them at the edge that ends the setup phase, so a read returns the register as it
  // was in its setup cycle.
  uint32_t access(uint32_t addr, bool write, uint32_t data, bool* slverr) {
    *port_.paddr = uint16_t(addr & 0xFFF);
    *port_.pwrite = write;
    *port_.pwdata = write ? data : 0;
    *port_.psel = 1;
    *port_.penable = 0;
    tick_();

    *port_.penable = 1;
    uint32_t rdata = 0;
    bool error = false;
    for (int wait = 0;; wait++) {
      settle_();
      if (*port_.pready) {
        rdata = *port_.prdata;
        error = *port_.pslverr;
        tick_();
        break;
      }
      wait_cycles++;
      if (wait == 0 && !allow_wait) fault("PREADY low in the access phase at " + hex(addr));
      if (wait >= max_wait) {
        fault("PREADY never rose at " + hex(addr));
        tick_();
        break;
      }
      tick_();
    }
    idle();
    if (slverr) *slverr = error;
    return rdata;
  }

  // Mapped registers must answer without PSLVERR.
  uint32_t read(uint32_t addr) {
    bool error;
    uint32_t value = access(addr, false, 0, &error);
    if (error) fault("PSLVERR on read of " + hex(addr));
    return value;
  }
  void write(uint32_t addr, uint32_t data) {
    bool error;
    access(addr, true, data, &error);
    if (error) fault("PSLVERR on write of " + hex(addr));
  }

  // A read or write whose setup cycle comes `distance` cycles after the access cycle of the
  // transfer before it, so 1 is back to back.
  uint32_t read_after(uint32_t addr, int distance) {
    for (int cycle = 1; cycle < distance; cycle++) tick_();
    return read(addr);
  }
  void write_after(uint32_t addr, uint32_t data, int distance) {
    for (int cycle = 1; cycle < distance; cycle++) tick_();
    write(addr, data);
  }

  bool failed() const { return !faults_.empty(); }
  const std::vector<std::string>& faults() const { return faults_; }
  void fault(const std::string& text) {
    if (faults_.size() < 20) fprintf(stderr, "[apb] %s\n", text.c_str());
    faults_.push_back(text);
  }

 private:
  QnApbPort port_;
  std::function<void()> settle_;
  std::function<void()> tick_;
  std::vector<std::string> faults_;

  static std::string hex(uint32_t v) {
    char buf[16];
    snprintf(buf, sizeof buf, "0x%03x", v);
    return buf;
  }
};

#endif
