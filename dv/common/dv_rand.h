#ifndef DV_RAND_H
#define DV_RAND_H

#include <cstdint>
#include <string>

// xoshiro256** seeded through splitmix64, so a named seed gives the same stream on every host.
class DvRandom {
 public:
  explicit DvRandom(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) {
    uint64_t x = seed;
    for (auto& word : state_) word = splitmix(x);
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t t = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= t;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  // Uniform in [0, bound), bound > 0.
  uint64_t below(uint64_t bound) { return bound <= 1 ? 0 : next() % bound; }
  // Uniform in [low, high].
  int64_t range(int64_t low, int64_t high) { return low + int64_t(below(uint64_t(high - low + 1))); }
  bool chance(double probability) { return double(next() >> 11) * (1.0 / 9007199254740992.0) < probability; }
  uint32_t word() { return uint32_t(next()); }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }
  static uint64_t splitmix(uint64_t& x) {
    uint64_t z = (x += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint64_t state_[4];
};

// FNV-1a of the test name mixed with its number, so "random_traffic" seed 3 differs from
// "backpressure" seed 3.
inline uint64_t dv_seed(const std::string& name, uint64_t number) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (char c : name) {
    hash ^= uint8_t(c);
    hash *= 0x100000001B3ull;
  }
  return hash ^ (number * 0x9E3779B97F4A7C15ull);
}

#endif
