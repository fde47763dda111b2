#ifndef AXI_AGENT_H
#define AXI_AGENT_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "axi_burst.h"
#include "dv_rand.h"
#include "lat_stats.h"
#include "tlm.h"

struct AxiKnobs {
  double ar_gap = 0.0;  // chance of an idle cycle before presenting the next request
  double aw_gap = 0.0;
  double w_gap = 0.0;
  double rready = 1.0;  // chance RREADY is high in a cycle
  double bready = 1.0;
  double w_lead = 0.0;  // chance a burst's W beats may start before its AW handshake
};

// Values the agent drives in one cycle.
struct AxiDrive {
  bool awvalid = false;
  AxiBurst aw;
  bool wvalid = false;
  const uint8_t* wdata = nullptr;
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  AxiBurst ar;
  bool rready = false;
};

// Values the DUT shows in the same cycle.
struct AxiSample {
  bool awready = false, wready = false, arready = false;
  bool bvalid = false, rvalid = false, rlast = false;
  uint32_t bid = 0, rid = 0;
  int bresp = 0, rresp = 0;
  uint8_t rdata[64];
};

class AxiHostAgent {
 public:
  AxiHostAgent(int port, Tlm* tlm, DvRandom* rng) : port_(port), tlm_(tlm), rng_(rng) {}

  AxiKnobs knobs;
  bool hold_w = false;  // no W beat is presented while set
  bool hold_aw = false;  // no new AW is presented while set
  bool hold_ar = false;  // no new AR is presented while set

  // OBSERVERS
  // Called after the model has checked a read beat or a B.
  std::function<void(const TlmBurst&, int beat, int resp, const uint8_t* data, uint64_t cycle)> on_read_beat;
  std::function<void(const TlmBurst&, int resp, uint64_t cycle)> on_write_resp;

  void queue_write(const AxiBurst& aw, const std::vector<TlmWriteBeat>& beats);
  void queue_read(const AxiBurst& ar);
  // Random data with strobes on the lanes each beat may write; strobe_density 1 fills them.
  std::vector<TlmWriteBeat> random_beats(const AxiBurst& aw, double strobe_density);

  void drive(AxiDrive& pins);
  void sample(const AxiDrive& pins, const AxiSample& dut, uint64_t cycle);
  void reset();

  size_t queued_reads() const { return ar_queue_.size(); }
  size_t queued_writes() const { return aw_queue_.size(); }
  size_t outstanding() const { return reads_outstanding_ + b_queue_.size() + w_queue_.size(); }
  bool idle() const { return ar_queue_.empty() && aw_queue_.empty() && w_queue_.empty() && outstanding() == 0; }

  std::vector<std::string> errors;
  uint64_t last_response = 0;
  uint64_t last_activity = 0;

  // STATISTICS
  uint64_t window_start = 0, window_end = 0;
  uint64_t window_r_beats = 0, window_w_beats = 0;
  uint64_t reads_done = 0, writes_done = 0;
  uint64_t r_beats = 0, w_beats = 0;
  uint64_t resp_count[4] = {0, 0, 0, 0};
  LatencyStats latency;

 private:
  void error(const std::string& text);

  int port_;
  Tlm* tlm_;
  DvRandom* rng_;

  std::vector<std::unique_ptr<TlmBurst>> owned_;
  std::deque<TlmBurst*> ar_queue_;
  std::deque<TlmBurst*> aw_queue_;
  std::deque<TlmBurst*> w_queue_;  // W order equals AW order
  std::deque<TlmBurst*> b_queue_;  // AW done, waiting for B
  std::map<uint32_t, std::deque<TlmBurst*>> r_by_id_;
  size_t reads_outstanding_ = 0;

  struct WState {
    int beat = 0;
    bool lead_allowed = false;
    bool aw_done = false;
  };
  std::map<TlmBurst*, WState> w_state_;

  bool ar_holding_ = false, aw_holding_ = false, w_holding_ = false;
  void release(TlmBurst* burst);
};

#endif
