#include <algorithm>

#include "hmp_model.h"

namespace hmp {

ChainResult run_chain(const Params& params, const std::vector<SlotInput>& slots, const std::vector<Commit>& commits,
                      const LutBank& initial_bank, const std::vector<ActEvent>& act_events) {
  std::vector<Commit> ordered(commits);
  std::stable_sort(ordered.begin(), ordered.end(),
                   [](const Commit& a, const Commit& b) { return a.composite_index < b.composite_index; });

  ChainResult result;
  result.composite.reserve(slots.size());
  result.interp.reserve(5 * slots.size());

  // carrier path and interpolator, commits at their composite sample
  CarrierModel carrier(params);
  InterpModel interp;
  size_t next_commit = 0;
  for (size_t c = 0; c < slots.size(); ++c) {
    while (next_commit < ordered.size() && ordered[next_commit].composite_index <= c) {
      carrier.commit(ordered[next_commit].carrier);
      ++next_commit;
    }
    const Iq composite = carrier.step(slots[c]);
    result.composite.push_back(composite);
    for (const Iq& sample : interp.step(composite)) {
      result.interp.push_back(sample);
    }
  }

  // cfr stages and output gain switch at fast sample 5c
  std::vector<CfrEvent> stage_events[2];
  std::vector<ActEvent> events;
  for (const Commit& commit : ordered) {
    const uint64_t fast_index = 5 * commit.composite_index;
    for (int stage = 0; stage < 2; ++stage) {
      CfrEvent event;
      event.sample_index = fast_index;
      event.config = commit.cfr[stage];
      event.table_flip = commit.table_flip[stage];
      if (event.table_flip) {
        event.table = commit.table[stage];
      }
      stage_events[stage].push_back(event);
    }
    ActEvent gain;
    gain.sample_index = fast_index;
    gain.kind = ActEvent::kGainOut;
    gain.gain_out = commit.gain_out;
    events.push_back(gain);
  }
  events.insert(events.end(), act_events.begin(), act_events.end());

  const CfrResult first = run_cfr_stage(params, result.interp, stage_events[0]);
  const CfrResult second = run_cfr_stage(params, first.out, stage_events[1]);
  result.cfr1 = first.out;
  result.cfr2 = second.out;
  result.clips[0] = first.clips;
  result.clips[1] = second.clips;

  // predistorter from its reset state
  ActResult act = run_actuator(params, result.cfr2, initial_bank, false, kUnityGain, events);
  result.v = std::move(act.v);
  result.z = std::move(act.z);
  result.saturated = act.saturated;
  return result;
}

}  // namespace hmp
