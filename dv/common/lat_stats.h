#ifndef LAT_STATS_H
#define LAT_STATS_H

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

class LatencyStats {
 public:
  void add(uint64_t cycles) { samples_.push_back(cycles); }
  void clear() { samples_.clear(); }
  void merge(const LatencyStats& other) { samples_.insert(samples_.end(), other.samples_.begin(), other.samples_.end()); }
  size_t count() const { return samples_.size(); }

  // Nearest-rank percentile.
  uint64_t percentile(double p) const {
    if (samples_.empty()) return 0;
    std::vector<uint64_t> sorted(samples_);
    std::sort(sorted.begin(), sorted.end());
    size_t rank = size_t(p / 100.0 * double(sorted.size()) + 0.999999);
    rank = std::min(std::max<size_t>(rank, 1), sorted.size());
    return sorted[rank - 1];
  }

  double mean() const {
    if (samples_.empty()) return 0.0;
    double sum = 0;
    for (uint64_t s : samples_) sum += double(s);
    return sum / double(samples_.size());
  }

  uint64_t max() const { return samples_.empty() ? 0 : *std::max_element(samples_.begin(), samples_.end()); }

  void print_histogram(const std::string& title, int bin_width = 0) const {
    std::printf("  %s: %zu reads, mean %.1f, p50 %llu, p90 %llu, p99 %llu, max %llu cycles\n", title.c_str(),
                samples_.size(), mean(), (unsigned long long)percentile(50), (unsigned long long)percentile(90),
                (unsigned long long)percentile(99), (unsigned long long)max());
    if (samples_.empty()) return;
    if (bin_width <= 0) bin_width = std::max<int>(4, int((max() + 31) / 32));
    std::vector<uint64_t> bins(size_t(max() / bin_width) + 1, 0);
    for (uint64_t s : samples_) bins[size_t(s / bin_width)]++;
    uint64_t peak = *std::max_element(bins.begin(), bins.end());
    for (size_t i = 0; i < bins.size(); i++) {
      if (bins[i] == 0) continue;
      int bar = int((bins[i] * 50 + peak - 1) / peak);
      std::printf("    %4zu-%-4zu %8llu %s\n", i * bin_width, i * bin_width + bin_width - 1,
                  (unsigned long long)bins[i], std::string(size_t(bar), '#').c_str());
    }
  }

 private:
  std::vector<uint64_t> samples_;
};

#endif
