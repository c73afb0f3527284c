#pragma once

#include "bench.h"

namespace tb {

void register_defaults(Bench& bench);
void register_limits(Bench& bench);
void clear_register(Bench& bench);
void busy_thresholds(Bench& bench);
void command_meetings(Bench& bench);
void self_threshold_mask(Bench& bench);
void writes_during_frames(Bench& bench);
void reset_during_i2c(Bench& bench);
void counter_saturation(Bench& bench);
void wrap_points(Bench& bench);
void calibration_queue(Bench& bench);
void calibration_latency(Bench& bench);
void calibration_window(Bench& bench);
void latency_write_pending(Bench& bench);
void link_reset_resent(Bench& bench);
void orbit_length_write(Bench& bench);
void read_capture(Bench& bench);

}  // namespace tb
