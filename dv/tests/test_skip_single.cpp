// Clock step whose catch-up skips the store update over entries with one pilot since their restart
#include <cmath>

#include "rate_step.h"
#include "registry.h"

namespace jdb {
namespace {

// Paths behind the strongest, with the delays rounded to whole 204.8 Msps samples
constexpr int ECHO_DELAYS[3] = {33, 97, 466};
constexpr double ECHO_LEVELS_DB[3] = {-20.1, -17.7, -19.3};

// A step early in the fourth sent symbol after the first output makes the catch-up's skipped
// passes meet entries with one pilot since their restart. Of the steps we ran 4 to 8 output
// symbols after the first, in parts of 0.05 of a symbol, only those before 0.25 of this one did.
constexpr int OUTPUTS_BEFORE_STEP = 4;
constexpr StepPoint STEP_POINT{0.10, 0.15};

LinkSpec single_pilot_spec(const std::string& name) {
  LinkSpec spec;
  spec.fft_size = 8192;
  spec.prefix = 1024;
  spec.rolloff = 64;
  spec.backoff = 32;
  spec.snr_db = 45.0;
  spec.cfo = 0.148;
  spec.ppm = 10.0;
  spec.interferer = false;

  // Echo phases from their own seed, so the rig's draws stay as for any other test
  Rng rng(seed_from_name(name + "/echoes"));
  for (int i = 0; i < 3; i++) {
    spec.echo_delays.push_back(ECHO_DELAYS[i]);
    spec.echo_gains.push_back(std::polar(std::pow(10.0, ECHO_LEVELS_DB[i] / 20.0), 2.0 * PI * rng.uniform()));
  }
  return spec;
}

TableSet single_pilot_tables(const LinkSpec& spec) {
  TableSet tables = link_tables(spec);
  tables.scale = 0x135a;
  tables.sp.spacing = 4;
  tables.sp.shift = 1;
  tables.sp.period = 4;
  tables.est_half = 7;
  tables.est_avg_acq = 1;
  tables.est_avg_track = 3;
  tables.est_noise_avg = 3;
  tables.est_age_limit = 12;
  return tables;
}

Register clock_step_8k_single_pilot("clock_step_8k_single_pilot", 1, 6000000, [](Env& env) {
  const LinkSpec spec = single_pilot_spec(env.name());
  rate_step_after_output(env, spec, single_pilot_tables(spec), 8, -10.0, OUTPUTS_BEFORE_STEP, STEP_POINT);
});

}  // namespace
}  // namespace jdb
