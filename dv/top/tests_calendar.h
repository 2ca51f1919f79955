// Steps the fixed-grant calendar tests share
#pragma once

#include <string>
#include <vector>

#include "calendar_model.h"
#include "tests.h"

namespace tb {

constexpr uint8_t FIXED_SLA = 3;

// LLIDs below fixed_llids are of class fixed, the others assured or best effort in turn
void calendar_tables(OltConfig& config, int llids, int fixed_llids);
// Evenly spread entries, LLIDs taken in turn
CalendarBank spread(int entries, const std::vector<int>& llids, uint32_t first_phase, uint16_t length,
                    const OltConfig& config);
// The swap checks on a calendar, as the specification gives them, or an empty string
std::string calendar_violation(const OltConfig& config, const CalendarBank& bank);
// Bring-up with a calendar in the first swap, and the clock load and enable timed for the model
bool calendar_bring_up(Env& env, CalendarModel& calendar, const CalendarBank& bank, bool discovery);
// Discovery on for the ONUs given only, until each is active
bool wait_active(Env& env, const std::vector<int>& onus, Cycle timeout);
std::vector<int> range(int from, int to);
void calendar_figures(Env& env, CalendarModel& calendar);

// A hand-over as software sees it, in OLT cycles, with the tail's distance beyond now + release lead at the boundary.
// Cleared is the cycle in which the first STATUS read that found SWAP_PENDING clear was taken.
struct SwapTiming {
  int64_t commanded = -1;
  int64_t boundary = -1;
  int64_t cleared = -1;
  int64_t tail_beyond = 0;
};

// One swap commanded mid-period and its hand-over checked
bool swap_and_check(Env& env, CalendarModel& calendar, const CalendarBank& next, bool second_command,
                    const std::string& label, SwapTiming* timing = nullptr);
// An empty calendar ends the fixed grants, then the end checks
void calendar_finish(Env& env, CalendarModel& calendar);
// Polls STATUS.SWAP_PENDING until it clears, giving the OLT time of the first read that found it clear
int64_t wait_swap(Env& env, CalendarModel& calendar, Cycle timeout, Cycle poll = 100);
// Runs to the middle of a period, so that a swap commanded then takes the boundary after it
void run_to_mid_period(Env& env, CalendarModel& calendar);

}  // namespace tb
