#ifndef APB_AGENT_H
#define APB_AGENT_H

#include <cstdint>
#include <deque>
#include <functional>

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint32_t prdata, bool pslverr, uint64_t cycle)> done;
};

struct ApbPins {
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
};

// Setup then access phase per transfer, back to back.
class ApbAgent {
 public:
  void queue(const ApbOp& op) { ops_.push_back(op); }
  bool idle() const { return ops_.empty() && !active_; }

  void drive(ApbPins& pins) {
    pins = ApbPins();
    if (!active_ && !ops_.empty()) {
      current_ = ops_.front();
      ops_.pop_front();
      active_ = true;
      access_ = false;
    }
    if (!active_) return;
    pins.psel = true;
    pins.penable = access_;
    pins.pwrite = current_.write;
    pins.paddr = current_.addr;
    pins.pwdata = current_.data;
  }

  void sample(const ApbPins& pins, bool pready, uint32_t prdata, bool pslverr, uint64_t cycle) {
    if (!active_) return;
    if (!pins.penable) {
      access_ = true;
      return;
    }
    if (!pready) return;
    active_ = false;
    transfers++;
    if (current_.done) current_.done(prdata, pslverr, cycle);
  }

  void reset() {
    ops_.clear();
    active_ = false;
    access_ = false;
  }

  uint64_t transfers = 0;

 private:
  std::deque<ApbOp> ops_;
  ApbOp current_;
  bool active_ = false;
  bool access_ = false;
};

#endif
