#include "scoreboard.h"

#include <algorithm>
#include <cstdio>
#include <sys/stat.h>

#include "check.h"
#include "signals.h"

namespace sim {

std::string iq_text(const hmp::Iq& sample) { return format("(%d,%d)", sample.i, sample.q); }

Scoreboard::Scoreboard(Bench& bench, Firmware& firmware, const std::string& run_text)
    : bench_(bench), firmware_(firmware), run_text_(run_text) {}

void Scoreboard::write_case(const std::string& unit, const std::string& text) {
  std::string directory = repository_root() + "/build/sim/cases";
  mkdir((repository_root() + "/build").c_str(), 0755);
  mkdir((repository_root() + "/build/sim").c_str(), 0755);
  mkdir(directory.c_str(), 0755);
  std::string block = "run: " + run_text_ + "\n" + text + "\n";
  FILE* file = std::fopen((directory + "/" + unit + ".txt").c_str(), "a");
  if (file == nullptr) return;
  std::fwrite(block.data(), 1, block.size(), file);
  std::fclose(file);
}

uint64_t Scoreboard::compare_stream(const std::string& board, const std::string& unit,
                                    const std::vector<hmp::Iq>& seen, const std::vector<hmp::Iq>& expected,
                                    const std::function<std::string(uint64_t)>& stimulus, uint64_t first,
                                    bool cascade) {
  uint64_t count = std::min(seen.size(), expected.size());
  uint64_t missed = 0;
  uint64_t first_miss = 0;
  std::string reduced;
  for (uint64_t index = first; index < count; index++) {
    if (seen[index] == expected[index]) continue;
    if (missed == 0) first_miss = index;
    missed++;
    std::string text = format("sample %llu: stimulus %s, expected %s, seen %s",
                              static_cast<unsigned long long>(index), stimulus(index).c_str(),
                              iq_text(expected[index]).c_str(), iq_text(seen[index]).c_str());
    checks().miss(board, text);
    if (missed <= 5) reduced += "  " + text + "\n";
  }
  if (count > first) checks().pass(board, count - first - missed);
  if (seen.size() < expected.size() / 2) {
    checks().miss(board, format("only %zu samples seen, the model has %zu", seen.size(), expected.size()));
  }
  if (missed > 0) {
    // a pure misalignment shows as the stream matching at a small offset
    std::string shift = "the stream matches the model at no offset within 24 samples";
    for (int offset = -24; offset <= 24; offset++) {
      if (offset == 0) continue;
      uint64_t good = 0;
      uint64_t tried = 0;
      for (uint64_t index = first + 64; index < count && tried < 4000; index++) {
        int64_t other = static_cast<int64_t>(index) + offset;
        if (other < 0 || other >= static_cast<int64_t>(expected.size())) continue;
        if (expected[other].i == 0 && expected[other].q == 0) continue;
        tried++;
        good += seen[index] == expected[other];
      }
      if (tried > 100 && good == tried) {
        shift = format("the seen stream equals the model delayed by %d samples", -offset);
        break;
      }
    }
    if (cascade) shift += ", and an earlier point already differs";
    checks().note(format("%s: %llu of %llu samples differ, first at sample %s; %s", board.c_str(),
                         static_cast<unsigned long long>(missed), static_cast<unsigned long long>(count - first),
                         format("%llu", static_cast<unsigned long long>(first_miss)).c_str(), shift.c_str()));
    if (!cascade) write_case(unit, format("%s: %llu of %llu samples differ (%s)\n%s", board.c_str(),
                            static_cast<unsigned long long>(missed), static_cast<unsigned long long>(count - first),
                            shift.c_str(), reduced.c_str()));
  }
  return missed;
}

static std::string slot_text(const std::vector<hmp::SlotInput>& slots, uint64_t index) {
  if (index >= slots.size()) return "none";
  const hmp::SlotInput& slot = slots[index];
  return format("slot %llu in0=%s%s in1=%s%s", static_cast<unsigned long long>(index),
                iq_text(slot.sample[0]).c_str(), slot.present[0] ? "" : "(absent)", iq_text(slot.sample[1]).c_str(),
                slot.present[1] ? "" : "(absent)");
}

static std::string window_text(const char* name, const std::vector<hmp::Iq>& stream, uint64_t index, int before) {
  std::string text = format("%s[%llu-%d..%llu]=", name, static_cast<unsigned long long>(index), before,
                            static_cast<unsigned long long>(index));
  for (int64_t at = static_cast<int64_t>(index) - before; at <= static_cast<int64_t>(index); at++) {
    if (at < 0 || at >= static_cast<int64_t>(stream.size())) continue;
    text += iq_text(stream[at]);
  }
  return text;
}

static std::vector<hmp::ActEvent> sorted(std::vector<hmp::ActEvent> events) {
  std::stable_sort(events.begin(), events.end(),
                   [](const hmp::ActEvent& a, const hmp::ActEvent& b) { return a.sample_index < b.sample_index; });
  return events;
}

// actuator output on [first, end) with every event, run on that window of the input only; the actuator
// keeps no state beyond its memory depth, so a short lead-in gives the same samples as a whole run
struct ActWindow {
  uint64_t start = 0;
  std::vector<hmp::Iq> z;
  const hmp::Iq& operator[](uint64_t index) const { return z[index - start]; }
};

static ActWindow actuator_window(const hmp::Params& params, const std::vector<hmp::Iq>& input,
                                 const std::vector<hmp::ActEvent>& events, uint64_t first, uint64_t end) {
  ActWindow window;
  end = std::min<uint64_t>(end, input.size());
  window.start = first > 16 ? (first - 16) & ~1ull : 0;
  hmp::LutBank bank = hmp::identity_bank(params);
  bool enable = false;
  int32_t gain_out = hmp::kUnityGain;
  std::vector<hmp::ActEvent> later;
  for (const auto& event : sorted(events)) {
    if (event.sample_index <= window.start) {
      if (event.kind == hmp::ActEvent::kSwap) bank = event.bank;
      if (event.kind == hmp::ActEvent::kEnable) enable = event.enable;
      if (event.kind == hmp::ActEvent::kGainOut) gain_out = event.gain_out;
    } else if (event.sample_index < end) {
      later.push_back(event);
      later.back().sample_index -= window.start;
    }
  }
  if (window.start >= end) return window;
  std::vector<hmp::Iq> slice(input.begin() + window.start, input.begin() + end);
  window.z = hmp::run_actuator(params, slice, bank, enable, gain_out, later).z;
  return window;
}

// a swap or an enable change lands between two pairs the harness cannot name from APB timing, so the model is
// run both ways and the seen stream must switch once from one to the other
void Scoreboard::resolve_act(Expected& expected) {
  const hmp::Params& params = bench_.params();
  hmp::LutBank initial = hmp::identity_bank(params);
  for (const auto& commit : expected.commits) {
    hmp::ActEvent event;
    event.kind = hmp::ActEvent::kGainOut;
    event.sample_index = 5 * commit.composite_index;
    event.gain_out = commit.gain_out;
    expected.act_events.push_back(event);
  }
  const std::vector<hmp::Iq>& seen = bench_.act.samples;
  const std::vector<hmp::Iq>& input = expected.chain.cfr2;
  const auto& changes = firmware_.act_changes;
  for (size_t number = 0; number < changes.size(); number++) {
    const ActChange& change = changes[number];
    const char* name = change.kind == hmp::ActEvent::kSwap ? "lut_swap" : "dpd_enable";
    uint64_t low = 2 * bench_.act.beats_before(change.setup_cycle);
    uint64_t high = number + 1 < changes.size() ? 2 * bench_.act.beats_before(changes[number + 1].setup_cycle)
                                                 : std::min<uint64_t>(seen.size(), input.size());
    high = std::min<uint64_t>(high, std::min<uint64_t>(seen.size(), input.size()));
    hmp::ActEvent event;
    event.kind = change.kind;
    event.bank = change.bank;
    event.enable = change.enable;
    event.sample_index = low;
    ActWindow before = actuator_window(params, input, expected.act_events, low, high);
    std::vector<hmp::ActEvent> with = expected.act_events;
    with.push_back(event);
    ActWindow after = actuator_window(params, input, with, low, high);

    int64_t last_old = -1;
    int64_t first_new = -1;
    uint64_t neither = 0;
    uint64_t returns = 0;
    uint64_t split_pairs = 0;
    for (uint64_t index = low; index < high; index++) {
      bool old_match = seen[index] == before[index];
      bool new_match = seen[index] == after[index];
      if (!old_match && !new_match) {
        neither++;
        if (neither <= 3) {
          checks().miss(name, format("sample %llu: stimulus x=%s, seen %s matches neither bank (old %s, new %s)",
                                     static_cast<unsigned long long>(index), iq_text(input[index]).c_str(),
                                     iq_text(seen[index]).c_str(), iq_text(before[index]).c_str(),
                                     iq_text(after[index]).c_str()));
        }
      }
      if (old_match && !new_match) {
        if (first_new >= 0) returns++;
        last_old = static_cast<int64_t>(index);
      }
      if (new_match && !old_match && first_new < 0) first_new = static_cast<int64_t>(index);
      if (index % 2 == 1) {
        bool lane0_old = seen[index - 1] == before[index - 1] && seen[index - 1] != after[index - 1];
        bool lane0_new = seen[index - 1] == after[index - 1] && seen[index - 1] != before[index - 1];
        bool lane1_old = old_match && !new_match;
        bool lane1_new = new_match && !old_match;
        if ((lane0_old && lane1_new) || (lane0_new && lane1_old)) split_pairs++;
      }
    }
    checks().expect(neither == 0, name, format("%llu samples after change %zu match neither model run",
                                               static_cast<unsigned long long>(neither), number));
    checks().expect(returns == 0, name, format("change %zu: %llu old-bank samples after the first new one, the switch is not single",
                                               number, static_cast<unsigned long long>(returns)));
    checks().expect(split_pairs == 0, name, format("change %zu: %llu pairs mix the old and the new bank", number,
                                                   static_cast<unsigned long long>(split_pairs)));
    uint64_t resolved = first_new >= 0 ? static_cast<uint64_t>(first_new) & ~1ull : low;
    if (first_new < 0 && last_old >= 0) resolved = (static_cast<uint64_t>(last_old) + 2) & ~1ull;
    if (change.kind == hmp::ActEvent::kSwap) {
      if (checks().expect(change.swap_ts_read, name, "SWAP_TS was never read")) {
        uint64_t stamp = change.swap_ts;
        bool even = stamp % 2 == 0;
        bool placed = static_cast<int64_t>(stamp) > last_old && (first_new < 0 || static_cast<int64_t>(stamp) <= first_new);
        checks().expect(even && placed, "swap_ts",
                        format("SWAP_TS %llu, but the last old-bank sample is %lld and the first new-bank sample %lld",
                               static_cast<unsigned long long>(stamp), static_cast<long long>(last_old),
                               static_cast<long long>(first_new)));
        if (even && placed) resolved = stamp;
      }
    }

    // pairs out of the predistorter by the completing cycle were looked up before the write, and pairs
    // that reach it after that cycle are looked up after it
    int64_t settled = change.sequencer ? change.setup_cycle : change.complete_cycle;
    int64_t earliest = static_cast<int64_t>(2 * bench_.act.beats_before(settled + 1));
    int64_t latest = static_cast<int64_t>(2 * bench_.cfr2.beats_before(change.complete_cycle + 1));
    int64_t lower = std::max<int64_t>(last_old + 1, earliest);
    lower += lower % 2;
    int64_t upper = first_new >= 0 ? std::min<int64_t>(first_new, latest) : latest;
    bool stamped = change.kind == hmp::ActEvent::kSwap && change.swap_ts_read;
    bool fits = stamped ? static_cast<int64_t>(resolved) >= earliest && static_cast<int64_t>(resolved) <= latest
                        : lower <= upper;
    checks().expect(fits, name,
                    format("the change lands at sample %llu (old up to %lld, new from %lld), but only samples %lld to "
                           "%lld can change with an access completing in cycle %lld",
                           static_cast<unsigned long long>(resolved), static_cast<long long>(last_old),
                           static_cast<long long>(first_new), static_cast<long long>(earliest),
                           static_cast<long long>(latest), static_cast<long long>(change.complete_cycle)));
    if (!stamped && fits) resolved = static_cast<uint64_t>(lower);
    checks().note(format("%s %zu: %s cycles %lld-%lld, first changed sample %llu", name, number,
                         change.sequencer ? "swap request and acknowledge" : "APB",
                         static_cast<long long>(change.setup_cycle), static_cast<long long>(change.complete_cycle),
                         static_cast<unsigned long long>(resolved)));
    event.sample_index = resolved;
    expected.act_events.push_back(event);
  }
  expected.act_events = sorted(expected.act_events);
  expected.act = hmp::run_actuator(params, input, initial, false, hmp::kUnityGain, expected.act_events);
}

// the pair in which a guard write takes effect is searched near the write, and the seen DAC stream must equal
// the model for one of the candidates
void Scoreboard::resolve_guard(Expected& expected) {
  const std::vector<hmp::Iq>& z = expected.act.z;
  const std::vector<hmp::Iq>& seen = bench_.dac.samples;
  const auto& actions = firmware_.guard_actions;
  uint32_t ramp_step = actions.empty() ? 0x100 : actions.front().ramp_step;
  for (size_t number = 0; number < actions.size(); number++) {
    const GuardAction& action = actions[number];
    ramp_step = action.ramp_step;
    uint64_t first = bench_.dac.beats_before(action.setup_cycle);
    first = first > 2 ? first - 2 : 0;
    uint64_t last = bench_.act.beats_before(action.complete_cycle + 12);
    uint64_t end_pair = number + 1 < actions.size() ? bench_.dac.beats_before(actions[number + 1].setup_cycle)
                                                    : seen.size() / 2;
    end_pair = std::min<uint64_t>(end_pair, std::min<uint64_t>(seen.size(), z.size()) / 2);
    std::vector<hmp::GuardEvent> chosen;
    bool found = false;
    bool tripped = false;
    uint64_t best_pair = first;
    uint64_t best_good = 0;

    // The specified pair is tried first, then the others by distance: the pair entering the guard after the
    // write for ENABLE and RELEASE, and for MUTE the ramp after a trip in the first pair entering in or after
    // six cycles before it. When the next write follows within the pipeline delay, several candidates fit the
    // compared stream, and the first one tried is taken.
    uint64_t specified = action.kind == GuardAction::kMute
                             ? bench_.act.beats_before(action.complete_cycle - 6) + 1
                             : bench_.act.beats_before(action.complete_cycle + 1);
    std::vector<uint64_t> candidates;
    for (uint64_t pair = first; pair <= last; pair++) candidates.push_back(pair);
    std::stable_sort(candidates.begin(), candidates.end(), [specified](uint64_t a, uint64_t b) {
      uint64_t da = a > specified ? a - specified : specified - a;
      uint64_t db = b > specified ? b - specified : specified - b;
      return da < db;
    });
    for (uint64_t pair : candidates) {
      if (found) break;
      std::vector<hmp::GuardEvent> events = expected.guard_events;
      bool trip = false;
      if (action.kind == GuardAction::kMute) {
        events.push_back({pair, hmp::GuardEvent::kRampDown});
      } else if (action.kind != GuardAction::kDisable) {
        if (action.kind == GuardAction::kRelease) events.push_back({pair, hmp::GuardEvent::kRampUp});
        int64_t trip_pair = hmp::guard_first_trip(z, pair, action.limits);
        if (trip_pair >= 0 && static_cast<uint64_t>(trip_pair) + 1 < end_pair + 64) {
          events.push_back({static_cast<uint64_t>(trip_pair) + 1, hmp::GuardEvent::kRampDown});
          trip = true;
        }
      }
      hmp::GuardResult result = hmp::run_guard(z, ramp_step, events);
      uint64_t good = 0;
      bool match = true;
      for (uint64_t index = 2 * first; index < 2 * end_pair; index++) {
        if (seen[index] != result.dac[index]) {
          match = false;
          break;
        }
        good++;
      }
      if (good >= best_good) {
        best_good = good;
        best_pair = pair;
      }
      if (match) {
        found = true;
        chosen = events;
        tripped = trip;
      }
    }
    const char* names[] = {"enable", "release", "mute", "disable"};
    if (found) {
      checks().pass("guard");
      expected.guard_events = chosen;
      if (tripped) expected.guard_trips++;
      checks().note(format("guard %s %zu: APB cycles %lld-%lld, %s", names[action.kind], number,
                           static_cast<long long>(action.setup_cycle), static_cast<long long>(action.complete_cycle),
                           tripped ? format("trip, ramp down from pair %llu",
                                            static_cast<unsigned long long>(chosen.back().pair_index)).c_str()
                                   : "no trip"));
    } else {
      uint64_t index = 2 * first + best_good;
      checks().miss("guard", format("guard %s %zu (APB cycles %lld-%lld): no pair from %llu to %llu gives the seen DAC "
                                    "stream; best candidate pair %llu first differs at sample %llu",
                                    names[action.kind], number, static_cast<long long>(action.setup_cycle),
                                    static_cast<long long>(action.complete_cycle), static_cast<unsigned long long>(first),
                                    static_cast<unsigned long long>(last), static_cast<unsigned long long>(best_pair),
                                    static_cast<unsigned long long>(index)));
      write_case("hmp_guard", format("guard %s with window %d, power limit %u, peak limit %u, peak count %u, ramp step %u: "
                                     "no effect pair in %llu..%llu matches the DAC stream",
                                     names[action.kind], action.limits.window_log2, action.limits.power_limit,
                                     action.limits.peak_limit, action.limits.peak_count, action.ramp_step,
                                     static_cast<unsigned long long>(first), static_cast<unsigned long long>(last)));
    }
  }
  expected.guard_ramp_step = ramp_step;
  expected.guard = hmp::run_guard(z, ramp_step, expected.guard_events);
  expected.dac = expected.guard.dac;

  // pa_mute rises in the cycle that shows the first pair of zero gain
  std::vector<int64_t> rises;
  const auto& mute = expected.guard.mute;
  uint64_t pairs = std::min<uint64_t>(mute.size(), bench_.dac.beat_cycle.size());
  for (uint64_t pair = 0; pair < pairs; pair++) {
    if (mute[pair] && (pair == 0 || !mute[pair - 1])) rises.push_back(bench_.dac.beat_cycle[pair]);
  }
  std::string seen_text;
  std::string wanted_text;
  for (int64_t cycle : bench_.mute_rise_cycle) seen_text += format(" %lld", static_cast<long long>(cycle));
  for (int64_t cycle : rises) wanted_text += format(" %lld", static_cast<long long>(cycle));
  checks().expect(rises == bench_.mute_rise_cycle, "pa_mute",
                  format("pa_mute rose in cycles [%s ], the first zero-gain pairs were on the port in [%s ]",
                         seen_text.c_str(), wanted_text.c_str()));
  // a RELEASE drops pa_mute in the next cycle when it was high, and a RELEASE in the ramp to mute leaves it low
  auto high_in = [this](int64_t cycle) {
    int64_t rise = -1;
    int64_t fall = -1;
    for (int64_t value : bench_.mute_rise_cycle) {
      if (value <= cycle) rise = std::max(rise, value);
    }
    for (int64_t value : bench_.mute_fall_cycle) {
      if (value <= cycle) fall = std::max(fall, value);
    }
    return rise > fall;
  };
  for (const auto& action : actions) {
    if (action.kind != GuardAction::kRelease) continue;
    bool high = high_in(action.complete_cycle);
    bool fell = std::find(bench_.mute_fall_cycle.begin(), bench_.mute_fall_cycle.end(), action.complete_cycle + 1) !=
                bench_.mute_fall_cycle.end();
    checks().expect(fell == high, "pa_mute",
                    format("RELEASE completed in cycle %lld with pa_mute %s, pa_mute %s in cycle %lld",
                           static_cast<long long>(action.complete_cycle), high ? "high" : "low",
                           fell ? "fell" : "did not fall", static_cast<long long>(action.complete_cycle + 1)));
  }
}

// a unit downstream of a miss is run again on the stream the design actually gave it, to place the fault
void Scoreboard::isolate_units(const Expected& expected, const bool failed[5]) {
  const hmp::Params& params = bench_.params();
  for (int stage = 0; stage < 2; stage++) {
    bool upstream = failed[0] || failed[1] || (stage == 1 && failed[2]);
    if (!upstream) continue;
    const std::vector<hmp::Iq>& input = stage == 0 ? bench_.interp.samples : bench_.cfr1.samples;
    const std::vector<hmp::Iq>& output = stage == 0 ? bench_.cfr1.samples : bench_.cfr2.samples;
    std::vector<hmp::CfrEvent> events;
    for (const auto& commit : expected.commits) {
      hmp::CfrEvent event;
      event.sample_index = 5 * commit.composite_index;
      event.config = commit.cfr[stage];
      event.table_flip = commit.table_flip[stage];
      event.table = commit.table[stage];
      events.push_back(event);
    }
    hmp::CfrResult alone = hmp::run_cfr_stage(params, input, events);
    compare_stream(format("cfr%d_on_seen_input", stage + 1), "hmp_cfr", output, alone.out,
                   [&](uint64_t index) { return window_text("seen input", input, index, 2); });
  }
  if (failed[0] || failed[1] || failed[2] || failed[3]) {
    hmp::ActResult alone = hmp::run_actuator(params, bench_.cfr2.samples, hmp::identity_bank(params), false,
                                             hmp::kUnityGain, expected.act_events);
    compare_stream("act_on_seen_input", "hmp_dpd_act", bench_.act.samples, alone.z,
                   [&](uint64_t index) { return window_text("seen input", bench_.cfr2.samples, index, params.mem_depth); });
  }
  if (failed[0] || failed[1] || failed[2] || failed[3] || failed[4]) {
    hmp::GuardResult alone = hmp::run_guard(bench_.act.samples, expected.guard_ramp_step, expected.guard_events);
    compare_stream("dac_on_seen_input", "hmp_guard", bench_.dac.samples, alone.dac,
                   [&](uint64_t index) { return window_text("seen input", bench_.act.samples, index, 0); });
  }
}

void Scoreboard::check_marks(const Expected& expected) {
  std::vector<uint64_t> composite_marks;
  for (const auto& commit : expected.commits) {
    if (commit.composite_index < bench_.composite.samples.size()) composite_marks.push_back(commit.composite_index);
  }
  auto compare = [&](const std::string& point, const TapStream& stream, uint64_t scale) {
    std::vector<uint64_t> wanted;
    for (uint64_t index : composite_marks) {
      if (index * scale < stream.samples.size()) wanted.push_back(index * scale);
    }
    std::string seen_text;
    std::string wanted_text;
    for (uint64_t index : stream.marks) seen_text += format(" %llu", static_cast<unsigned long long>(index));
    for (uint64_t index : wanted) wanted_text += format(" %llu", static_cast<unsigned long long>(index));
    checks().expect(stream.marks == wanted, "commit_mark",
                    format("%s marks at samples [%s ], the commits mark [%s ]", point.c_str(), seen_text.c_str(),
                           wanted_text.c_str()));
  };
  compare("composite", bench_.composite, 1);
  compare("interp", bench_.interp, 5);
  compare("cfr1", bench_.cfr1, 5);
  compare("cfr2", bench_.cfr2, 5);
  compare("act", bench_.act, 5);
}

void Scoreboard::check_histograms(const Expected& expected) {
  for (const auto& request : firmware_.histograms) {
    if (!request.done) continue;
    const TapStream& tap = request.dac_source ? bench_.dac : bench_.cfr2;
    uint64_t earliest = 2 * tap.beats_before(request.setup_cycle);
    uint64_t latest = 2 * tap.beats_before(request.complete_cycle + 16);
    checks().expect(request.ts >= earliest && request.ts <= latest, "histogram",
                    format("HIST_TS %u, the source was at samples %llu to %llu around HIST_START", request.ts,
                           static_cast<unsigned long long>(earliest), static_cast<unsigned long long>(latest)));
    const std::vector<hmp::Iq>& stream = request.dac_source ? expected.dac : expected.chain.cfr2;
    if (!checks().expect(request.ts + 2ull * request.pairs <= stream.size(), "histogram",
                         "the histogram runs past the modelled stream")) {
      continue;
    }
    std::array<uint32_t, 32> bins = hmp::histogram(stream, request.ts, 2ull * request.pairs, request.shift);
    for (int bin = 0; bin < 32; bin++) {
      checks().expect(bins[bin] == request.bins[bin], "histogram",
                      format("%s source, shift %d, %u pairs from sample %u: bin %d expected %u, seen %u",
                             request.dac_source ? "DAC" : "CFR", request.shift, request.pairs, request.ts, bin,
                             bins[bin], request.bins[bin]));
    }
  }
}

void Scoreboard::check_sample_count() {
  for (const auto& [cycle, value] : firmware_.sample_count_reads) {
    uint64_t beats = bench_.act.beats_before(cycle);
    bool on_port = beats < bench_.act.beat_cycle.size() && bench_.act.beat_cycle[beats] == cycle;
    if (!on_port) continue;
    checks().expect(value == static_cast<uint32_t>(2 * beats), "sample_count",
                    format("SAMPLE_COUNT read in cycle %lld gave %u, the pair leaving the predistorter starts at sample %llu",
                           static_cast<long long>(cycle), value, static_cast<unsigned long long>(2 * beats)));
  }
}

Expected Scoreboard::check(const FinalCounts& counts) {
  Expected expected;
  const hmp::Params& params = bench_.params();
  for (const auto& pending : bench_.commits()) {
    if (pending.resolved) expected.commits.push_back(pending.commit);
  }
  expected.chain = hmp::run_chain(params, bench_.slots, expected.commits, hmp::identity_bank(params), {});
  const auto& chain = expected.chain;
  const auto& slots = bench_.slots;

  bool failed[5] = {false, false, false, false, false};
  failed[0] = compare_stream("composite", "hmp_carrier", bench_.composite.samples, chain.composite,
                             [&](uint64_t index) { return slot_text(slots, index); }) > 0;
  failed[1] = compare_stream("interp", "hmp_interp", bench_.interp.samples, chain.interp,
                             [&](uint64_t index) { return window_text("composite", chain.composite, index / 5, 2); }, 0,
                             failed[0]) > 0;
  failed[2] = compare_stream("cfr1", "hmp_cfr", bench_.cfr1.samples, chain.cfr1,
                             [&](uint64_t index) { return window_text("interp", chain.interp, index, 2); }, 0,
                             failed[0] || failed[1]) > 0;
  failed[3] = compare_stream("cfr2", "hmp_cfr", bench_.cfr2.samples, chain.cfr2,
                             [&](uint64_t index) { return window_text("cfr1", chain.cfr1, index, 2); }, 0,
                             failed[0] || failed[1] || failed[2]) > 0;

  resolve_act(expected);
  bool upstream = failed[0] || failed[1] || failed[2] || failed[3];
  failed[4] = compare_stream("act", "hmp_dpd_act", bench_.act.samples, expected.act.z,
                             [&](uint64_t index) { return window_text("cfr2", chain.cfr2, index, params.mem_depth); }, 0,
                             upstream) > 0;

  resolve_guard(expected);
  compare_stream("dac", "hmp_guard", bench_.dac.samples, expected.dac,
                 [&](uint64_t index) { return window_text("z", expected.act.z, index, 0); }, 0, upstream || failed[4]);
  isolate_units(expected, failed);

  check_marks(expected);
  check_histograms(expected);
  check_sample_count();

  if (counts.valid) {
    for (int carrier = 0; carrier < 2; carrier++) {
      checks().expect(counts.underflow[carrier] == bench_.expected_underflow[carrier], "counters",
                      format("UNDERFLOW%d reads %u, the harness left %llu slots empty", carrier, counts.underflow[carrier],
                             static_cast<unsigned long long>(bench_.expected_underflow[carrier])));
    }
    for (int stage = 0; stage < 2; stage++) {
      checks().expect(counts.clips[stage] == chain.clips[stage], "counters",
                      format("CFR%d_CLIP_COUNT reads %u, the model hard-clipped %llu peaks", stage + 1,
                             counts.clips[stage], static_cast<unsigned long long>(chain.clips[stage])));
    }
    if (counts.guard_valid) {
      checks().expect(counts.guard_trips == expected.guard_trips, "counters",
                      format("GUARD_TRIP_COUNT reads %u, the model tripped %llu times", counts.guard_trips,
                             static_cast<unsigned long long>(expected.guard_trips)));
    }
    checks().expect(counts.dac_saturated == expected.act.saturated, "counters",
                    format("DAC_SAT_COUNT reads %u, the model saturated %llu samples", counts.dac_saturated,
                           static_cast<unsigned long long>(expected.act.saturated)));
  }
  return expected;
}

void Scoreboard::dump(const std::string& directory, const Expected& expected) {
  mkdir(directory.c_str(), 0755);
  std::vector<hmp::Iq> inputs[2];
  for (const auto& slot : bench_.slots) {
    for (int carrier = 0; carrier < 2; carrier++) {
      inputs[carrier].push_back(slot.present[carrier] ? slot.sample[carrier] : hmp::Iq{});
    }
  }
  bool ok = true;
  ok &= write_iq16(directory + "/in0.iq16", inputs[0]);
  ok &= write_iq16(directory + "/in1.iq16", inputs[1]);
  ok &= write_iq16(directory + "/composite.iq16", bench_.composite.samples);
  ok &= write_iq16(directory + "/interp.iq16", bench_.interp.samples);
  ok &= write_iq16(directory + "/cfr1.iq16", bench_.cfr1.samples);
  ok &= write_iq16(directory + "/cfr2.iq16", bench_.cfr2.samples);
  ok &= write_iq16(directory + "/act.iq16", bench_.act.samples);
  ok &= write_iq16(directory + "/dac.iq16", bench_.dac.samples);
  ok &= write_iq16(directory + "/model_composite.iq16", expected.chain.composite);
  ok &= write_iq16(directory + "/model_interp.iq16", expected.chain.interp);
  ok &= write_iq16(directory + "/model_cfr1.iq16", expected.chain.cfr1);
  ok &= write_iq16(directory + "/model_cfr2.iq16", expected.chain.cfr2);
  ok &= write_iq16(directory + "/model_act.iq16", expected.act.z);
  ok &= write_iq16(directory + "/model_dac.iq16", expected.dac);
  checks().expect(ok, "dump", "could not write the sample files into " + directory);
}

}  // namespace sim
