// Bring-up and figure steps that the OFDMA test files share
#pragma once

#include "ofdma_env.h"

namespace tb {

// Enabled entries on two assured service levels whose buckets never limit a grant
void ofdma_tables(OfdmaConfig& config, int llids);
OfdmaOnu& add_onu(OfdmaEnv& env, Cycle rtt_cycles, double load, int pending_depth = 4);
bool start(OfdmaEnv& env, Cycle registration_timeout = 3000000);
void latency_figures(OfdmaEnv& env);
void frame_figures(OfdmaEnv& env);
void onu_figures(OfdmaEnv& env);

}  // namespace tb
