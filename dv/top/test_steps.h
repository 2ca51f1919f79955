// Bring-up and figure steps that the TDMA test files share
#pragma once

#include "env.h"

namespace tb {

// Every LLID a test can register gets an enabled entry, on service levels 0 and 1 in turn
void default_tables(OltConfig& config, int llids);
void add_onus(Env& env, int count, double load, double max_km = 20.0);
// Reset, software bring-up and registration of every ONU, then discovery off
bool start(Env& env, Cycle registration_timeout = 1500000);
void latency_figures(Env& env);
void traffic_figures(Env& env);

}  // namespace tb
