#ifndef TEMP_DRIVER_H
#define TEMP_DRIVER_H

#include <cstdint>

#include "dv_rand.h"

// Temperature code of one stack. A ramp moves one code per step cycles toward the target.
class TempDriver {
 public:
  void set(uint8_t code) {
    value_ = target_ = code;
    split_ = false;
  }
  // The bits in early change one cycle ahead of the others, as the interface allows.
  void set_split(uint8_t code, uint8_t early) {
    value_ = uint8_t((value_ & ~early) | (code & early));
    target_ = code;
    split_ = true;
    split_shown_ = false;
  }
  void ramp_to(uint8_t code, int step_cycles) {
    target_ = code;
    step_ = step_cycles < 1 ? 1 : step_cycles;
    count_ = 0;
  }
  uint8_t tick() {
    if (split_) {
      if (split_shown_) {
        value_ = target_;
        split_ = false;
      }
      split_shown_ = true;
      return value_;
    }
    if (value_ != target_ && ++count_ >= step_) {
      count_ = 0;
      value_ = uint8_t(value_ < target_ ? value_ + 1 : value_ - 1);
    }
    return value_;
  }
  uint8_t value() const { return value_; }

 private:
  uint8_t value_ = 100;
  uint8_t target_ = 100;
  int step_ = 1;
  int count_ = 0;
  bool split_ = false;
  bool split_shown_ = false;
};

#endif
