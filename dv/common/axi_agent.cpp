#include "axi_agent.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

void AxiHostAgent::error(const std::string& text) {
  if (errors.size() < 50) errors.push_back(text);
}

void AxiHostAgent::queue_write(const AxiBurst& aw, const std::vector<TlmWriteBeat>& beats) {
  owned_.emplace_back(new TlmBurst());
  TlmBurst* burst = owned_.back().get();
  burst->port = port_;
  burst->is_write = true;
  burst->ax = aw;
  burst->wbeats = beats;
  aw_queue_.push_back(burst);
  w_queue_.push_back(burst);
  WState state;
  state.lead_allowed = rng_->chance(knobs.w_lead);
  w_state_[burst] = state;
}

void AxiHostAgent::queue_read(const AxiBurst& ar) {
  owned_.emplace_back(new TlmBurst());
  TlmBurst* burst = owned_.back().get();
  burst->port = port_;
  burst->is_write = false;
  burst->ax = ar;
  ar_queue_.push_back(burst);
}

std::vector<TlmWriteBeat> AxiHostAgent::random_beats(const AxiBurst& aw, double strobe_density) {
  std::vector<TlmWriteBeat> beats(static_cast<size_t>(aw.beats()));
  for (int i = 0; i < aw.beats(); i++) {
    TlmWriteBeat& beat = beats[size_t(i)];
    for (int w = 0; w < 16; w++) {
      uint32_t value = rng_->word();
      std::memcpy(beat.data + 4 * w, &value, 4);
    }
    int low = 0, high = 63;
    axi_beat_lanes(aw, i, low, high);
    high = std::min(high, 63);
    beat.strb = 0;
    for (int lane = low; lane <= high; lane++) {
      if (strobe_density >= 1.0 || rng_->chance(strobe_density)) beat.strb |= uint64_t(1) << lane;
    }
  }
  return beats;
}

void AxiHostAgent::release(TlmBurst* burst) {
  w_state_.erase(burst);
  for (auto it = owned_.begin(); it != owned_.end(); ++it) {
    if (it->get() == burst) {
      std::swap(*it, owned_.back());
      owned_.pop_back();
      return;
    }
  }
}

void AxiHostAgent::reset() {
  for (auto& burst : owned_) tlm_->drop(*burst);
  owned_.clear();
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  r_by_id_.clear();
  w_state_.clear();
  reads_outstanding_ = 0;
  ar_holding_ = aw_holding_ = w_holding_ = false;
}

// DRIVE
void AxiHostAgent::drive(AxiDrive& pins) {
  pins = AxiDrive();

  if (!ar_queue_.empty() && (ar_holding_ || (!hold_ar && !rng_->chance(knobs.ar_gap)))) {
    ar_holding_ = true;
    pins.arvalid = true;
    pins.ar = ar_queue_.front()->ax;
  }
  if (!aw_queue_.empty() && (aw_holding_ || (!hold_aw && !rng_->chance(knobs.aw_gap)))) {
    aw_holding_ = true;
    pins.awvalid = true;
    pins.aw = aw_queue_.front()->ax;
  }
  if (!w_queue_.empty() && (!hold_w || w_holding_)) {
    TlmBurst* burst = w_queue_.front();
    WState& state = w_state_[burst];
    bool may_send = state.aw_done || state.lead_allowed;
    if (may_send && (w_holding_ || !rng_->chance(knobs.w_gap))) {
      w_holding_ = true;
      const TlmWriteBeat& beat = burst->wbeats[size_t(state.beat)];
      pins.wvalid = true;
      pins.wdata = beat.data;
      pins.wstrb = beat.strb;
      pins.wlast = state.beat == burst->ax.len;
    }
  }
  pins.bready = knobs.bready >= 1.0 || rng_->chance(knobs.bready);
  pins.rready = knobs.rready >= 1.0 || rng_->chance(knobs.rready);
}

// SAMPLE
void AxiHostAgent::sample(const AxiDrive& pins, const AxiSample& dut, uint64_t cycle) {
  char text[300];
  const bool in_window = cycle >= window_start && cycle < window_end;

  // address channels
  if (pins.arvalid && dut.arready) {
    TlmBurst* burst = ar_queue_.front();
    ar_queue_.pop_front();
    ar_holding_ = false;
    tlm_->on_address(*burst, cycle);
    r_by_id_[burst->ax.id].push_back(burst);
    reads_outstanding_++;
    last_activity = cycle;
  }
  if (pins.awvalid && dut.awready) {
    TlmBurst* burst = aw_queue_.front();
    aw_queue_.pop_front();
    aw_holding_ = false;
    tlm_->on_address(*burst, cycle);
    b_queue_.push_back(burst);
    w_state_[burst].aw_done = true;
    last_activity = cycle;
  }

  // write data
  if (pins.wvalid && dut.wready) {
    TlmBurst* burst = w_queue_.front();
    WState& state = w_state_[burst];
    state.beat++;
    w_holding_ = false;
    w_beats++;
    if (in_window) window_w_beats++;
    if (state.beat == burst->ax.beats()) w_queue_.pop_front();
    last_activity = cycle;
  }

  // write response
  if (pins.bready && dut.bvalid) {
    last_response = last_activity = cycle;
    if (b_queue_.empty()) {
      std::snprintf(text, sizeof text, "port %d cycle %llu: B id %u with no write outstanding", port_,
                    (unsigned long long)cycle, dut.bid);
      error(text);
    } else {
      TlmBurst* burst = b_queue_.front();
      b_queue_.pop_front();
      if (dut.bid != burst->ax.id) {
        std::snprintf(text, sizeof text, "port %d cycle %llu: B id %u, expected %u (AW order)", port_,
                      (unsigned long long)cycle, dut.bid, burst->ax.id);
        error(text);
      }
      auto ws = w_state_.find(burst);
      if (ws != w_state_.end() && ws->second.beat < burst->ax.beats()) {
        std::snprintf(text, sizeof text, "port %d cycle %llu: B id %u before the last W beat", port_,
                      (unsigned long long)cycle, dut.bid);
        error(text);
        for (auto it = w_queue_.begin(); it != w_queue_.end(); ++it) {
          if (*it == burst) {
            w_queue_.erase(it);
            break;
          }
        }
      }
      std::string message;
      if (!tlm_->on_write_resp(*burst, dut.bresp, cycle, message)) {
        std::snprintf(text, sizeof text, "cycle %llu: ", (unsigned long long)cycle);
        error(text + message);
      }
      resp_count[dut.bresp & 3]++;
      if (on_write_resp) on_write_resp(*burst, dut.bresp, cycle);
      writes_done++;
      release(burst);
    }
  }

  // read data
  if (pins.rready && dut.rvalid) {
    last_response = last_activity = cycle;
    r_beats++;
    if (in_window) window_r_beats++;
    auto queue = r_by_id_.find(dut.rid);
    if (queue == r_by_id_.end() || queue->second.empty()) {
      std::snprintf(text, sizeof text, "port %d cycle %llu: R id %u with no read outstanding", port_,
                    (unsigned long long)cycle, dut.rid);
      error(text);
      return;
    }
    TlmBurst* burst = queue->second.front();
    const bool last_expected = burst->beats_seen == burst->ax.len;
    if (dut.rlast != last_expected) {
      std::snprintf(text, sizeof text, "port %d cycle %llu: R id %u beat %d of %d has RLAST %d", port_,
                    (unsigned long long)cycle, dut.rid, burst->beats_seen, burst->ax.beats(), int(dut.rlast));
      error(text);
    }
    std::string message;
    const int beat = burst->beats_seen;
    if (!tlm_->on_read_beat(*burst, dut.rresp, dut.rdata, cycle, message)) {
      std::snprintf(text, sizeof text, "cycle %llu: ", (unsigned long long)cycle);
      error(text + message);
    }
    if (on_read_beat) on_read_beat(*burst, beat, dut.rresp, dut.rdata, cycle);
    resp_count[dut.rresp & 3]++;
    if (burst->done) {
      if (burst->handshake_cycle >= window_start && burst->handshake_cycle < window_end) {
        latency.add(cycle - burst->handshake_cycle);
      }
      queue->second.pop_front();
      reads_outstanding_--;
      reads_done++;
      release(burst);
    }
  }
}
