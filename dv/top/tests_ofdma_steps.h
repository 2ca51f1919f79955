// Steps the OFDMA test files share
#pragma once

#include "ofdma_calendar.h"
#include "tests_ofdma.h"

namespace tb {

constexpr uint8_t FIXED_SLA = 3;

// Enabled entries on two assured service levels whose buckets never limit a grant
void ofdma_tables(OfdmaConfig& config, int llids);
OfdmaOnu& add_onu(OfdmaEnv& env, Cycle rtt_cycles, double load, int pending_depth = 4);
// Reset, software bring-up and registration of every ONU, then discovery off
bool start(OfdmaEnv& env, Cycle registration_timeout = 3000000);
// The first ONUs register before the rest, which then take a full load
bool register_watched_first(OfdmaEnv& env, int watched);
void latency_figures(OfdmaEnv& env);
void frame_figures(OfdmaEnv& env);
void onu_figures(OfdmaEnv& env);

// Reservation frames
void fixed_class(OfdmaConfig& config, int fixed);
bool calendar_bring_up(OfdmaEnv& env, OfdmaCalendar& calendar, const CalendarBank& bank);
// The fixed ONUs register one at a time, so that ONU n gets the LLID n the calendar names
bool register_in_order(OfdmaEnv& env, int fixed);
// Runs to the middle of a service cycle, so that a swap commanded then takes the boundary after it
void run_to_mid_period(OfdmaEnv& env, OfdmaCalendar& calendar);
// An empty calendar ends the reservations, then the end checks
void calendar_finish(OfdmaEnv& env, OfdmaCalendar& calendar);
void calendar_figures(OfdmaCalendar& calendar);

}  // namespace tb
