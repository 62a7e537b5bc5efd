// Tracker-lifetime profile: phases of every read-class tracker, timed from the events
// that the lhn_tracker_profile monitor (bound into lhn_tracker) hands over by DPI-C.
// The profile is informative only, no test checks it.
#pragma once

#include <cstdint>

namespace lhn {

// Prints mean and 99th percentile of each phase over the read-class trackers allocated
// since the last reset of the design, and the share of tracker occupancy per phase.
// A test calls it at the end of its measurement window, before it drains.
void print_tracker_profile(const char* title);

// Drops the records gathered so far, so a test can leave its warm-up out.
void restart_tracker_profile();

}  // namespace lhn
