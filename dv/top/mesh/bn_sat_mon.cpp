// Saturation monitor counters

#include <cstdint>
#include <cstring>

namespace {

constexpr int kNodes = 64;
constexpr int kPorts = 7;
constexpr int kLagBins = 256;
constexpr int kValueBins = 256;

struct Counters {
  int64_t heads;
  int64_t multi;
  int64_t stale;
  int64_t lag_sum;
  int64_t lag_max;
  int64_t lag_bins[kLagBins];
  int64_t differs;
  int64_t flits[kNodes][kPorts];
  int64_t count_samples;
  int64_t count_sum;
  int64_t count_max;
  int64_t count_at_clamp;
  int64_t sent;
  int64_t sent_sum;
  int64_t sent_max;
  int64_t sent_bins[kValueBins];
};

bool enabled = false;
Counters counters;

// Smallest value v with at least the given share of the histogram at or below v
int64_t quantile(const int64_t *bins, int size, int64_t total, double share) {
  if (total == 0) return 0;
  int64_t seen = 0;
  for (int i = 0; i < size; i++) {
    seen += bins[i];
    if (seen >= share * total) return i;
  }
  return size - 1;
}

}  // namespace

extern "C" void bn_sat_mon_enable(int on) { enabled = on != 0; }

extern "C" void bn_sat_mon_clear() { std::memset(&counters, 0, sizeof(counters)); }

extern "C" void bn_sat_mon_select(int node, int multi, int stale, int lag, int differs) {
  (void)node;
  if (!enabled) return;
  counters.heads++;
  if (!multi) return;
  counters.multi++;
  counters.differs += differs != 0;
  if (!stale) return;
  counters.stale++;
  counters.lag_sum += lag;
  if (lag > counters.lag_max) counters.lag_max = lag;
  counters.lag_bins[lag < kLagBins ? lag : kLagBins - 1]++;
}

extern "C" void bn_sat_mon_cycle(int node, int sent, int count, int clamp, int cost_valid,
                                 int cost_value) {
  if (!enabled || node < 0 || node >= kNodes) return;
  for (int p = 0; p < kPorts; p++) counters.flits[node][p] += (sent >> p) & 1;
  counters.count_samples++;
  counters.count_sum += count;
  if (count > counters.count_max) counters.count_max = count;
  counters.count_at_clamp += count >= clamp;
  if (cost_valid) {
    counters.sent++;
    counters.sent_sum += cost_value;
    if (cost_value > counters.sent_max) counters.sent_max = cost_value;
    counters.sent_bins[cost_value & (kValueBins - 1)]++;
  }
}

// Flits sent by one node through one output port
extern "C" int64_t bn_sat_mon_flits(int node, int port) {
  if (node < 0 || node >= kNodes || port < 0 || port >= kPorts) return 0;
  return counters.flits[node][port];
}

// Summary figures by name, so the testbench needs one function for all of them
extern "C" double bn_sat_mon_figure(const char *name) {
  const Counters &c = counters;
  auto ratio = [](int64_t a, int64_t b) { return b == 0 ? 0.0 : double(a) / double(b); };
  if (!std::strcmp(name, "heads")) return double(c.heads);
  if (!std::strcmp(name, "multi_share")) return ratio(c.multi, c.heads);
  if (!std::strcmp(name, "stale_share")) return ratio(c.stale, c.multi);
  if (!std::strcmp(name, "differs_share")) return ratio(c.differs, c.multi);
  if (!std::strcmp(name, "lag_mean")) return ratio(c.lag_sum, c.stale);
  if (!std::strcmp(name, "lag_p90")) return double(quantile(c.lag_bins, kLagBins, c.stale, 0.9));
  if (!std::strcmp(name, "lag_max")) return double(c.lag_max);
  if (!std::strcmp(name, "count_mean")) return ratio(c.count_sum, c.count_samples);
  if (!std::strcmp(name, "count_max")) return double(c.count_max);
  if (!std::strcmp(name, "count_clamp_share")) return ratio(c.count_at_clamp, c.count_samples);
  if (!std::strcmp(name, "value_mean")) return ratio(c.sent_sum, c.sent);
  if (!std::strcmp(name, "value_p90")) return double(quantile(c.sent_bins, kValueBins, c.sent, 0.9));
  if (!std::strcmp(name, "value_max")) return double(c.sent_max);
  if (!std::strcmp(name, "value_max_share")) return ratio(c.sent_bins[254], c.sent);
  if (!std::strcmp(name, "sent")) return double(c.sent);
  return -1.0;
}
