#pragma once

#include "bench.h"

namespace tb {

void hit_double_error(Bench& bench);
void reset_chain_upset(Bench& bench);
void index_error_lookup(Bench& bench);
void index_error_retire(Bench& bench);
void tmr_at_use_datapath(Bench& bench);
void tmr_at_use_control(Bench& bench);
void tmr_at_use_overflow(Bench& bench);
void run_flag_upset(Bench& bench);

}  // namespace tb
