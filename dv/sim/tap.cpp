#include "Vhmp_top__Dpi.h"
#include "bench.h"

void hmp_tap_cycle(svBit reset_n, svBit composite_valid, svBit composite_mark, unsigned int composite_data,
                   svBit interp_valid, svBit interp_mark, unsigned long long interp_data, svBit cfr1_valid, svBit cfr1_mark,
                   unsigned long long cfr1_data, svBit cfr2_valid, svBit cfr2_mark, unsigned long long cfr2_data, svBit act_valid,
                   svBit act_mark, unsigned long long act_data) {
  sim::Bench* bench = sim::current_bench();
  if (bench == nullptr) return;
  const bool valid[4] = {interp_valid != 0, cfr1_valid != 0, cfr2_valid != 0, act_valid != 0};
  const bool mark[4] = {interp_mark != 0, cfr1_mark != 0, cfr2_mark != 0, act_mark != 0};
  const uint64_t data[4] = {static_cast<uint64_t>(interp_data), static_cast<uint64_t>(cfr1_data),
                            static_cast<uint64_t>(cfr2_data), static_cast<uint64_t>(act_data)};
  bench->tap_cycle(reset_n != 0, composite_valid != 0, composite_mark != 0, static_cast<uint32_t>(composite_data),
                   valid, mark, data);
}

void hmp_tap_lut(svBit reset_n, svBit write, unsigned int branch, unsigned int entry, unsigned int wdata,
                 svBit mark_stale, svBit build_pass, svBit swap_req, svBit swap_ack) {
  sim::Bench* bench = sim::current_bench();
  if (bench == nullptr || reset_n == 0) return;
  bench->lut_tap(write != 0, static_cast<int>(branch), static_cast<int>(entry), static_cast<uint32_t>(wdata),
                 mark_stale != 0, build_pass != 0, swap_req != 0, swap_ack != 0);
}
