// Engine rate tests

#include "bp_bench.h"
#include "tests.h"

namespace bp {

using tb::format;
using tb::Harness;
using tb::progress;

namespace {

struct Rates {
  double build = 0;
  double probe = 0;
  RunResult result;
};

// Unique build keys, and probes that match one build tuple each or none
Plan rate_plan(Harness& h, uint32_t n, uint32_t m, unsigned code, bool probes_match) {
  Plan plan = make_plan(h, n, 0, code, code, true);
  plan.job.bits = code == 3 ? 12 : 15;
  plan.job.hash_mode = true;
  if (probes_match) {
    plan.probe.tuples = probe_from(h.rng, plan.build.tuples, m, code, true);
  } else {
    KeySpec none;
    none.kind = Keys::Disjoint;
    none.salt = h.rng.below(1024);
    plan.probe.tuples = make_tuples(h.rng, m, code, true, none);
  }
  return plan;
}

Rates measure(Harness& h, Plan& plan, const char* label, double build_units, double probe_units) {
  progress(format("[%llu] rate run: %s", (unsigned long long)h.cycle(), label));
  place(h, plan);
  Rates rates;
  rates.result = run_plan(h, plan);
  if (!rates.result.build_cycles || !rates.result.probe_cycles) h.fail("a phase window was not seen at the ports");
  rates.build = build_units / double(rates.result.build_cycles);
  rates.probe = probe_units / double(rates.result.probe_cycles);
  progress(format("%s: build phase %llu cycles, %.3f per cycle; probe phase %llu cycles, %.3f per cycle", label,
                  (unsigned long long)rates.result.build_cycles, rates.build,
                  (unsigned long long)rates.result.probe_cycles, rates.probe));
  return rates;
}

void require(Harness& h, const char* name, double figure, double target, const char* unit) {
  const std::string units = *unit ? std::string(" ") + unit : "";
  progress(format("%s: %.3f%s, target %.3f", name, figure, units.c_str(), target));
  if (figure < target) h.fail(format("%s below its target: %.3f%s, target %.3f", name, figure, units.c_str(), target));
}

void test_rate_j1(Harness& h) {
  fixed_fabric(h);
  start_engine(h);
  Plan plan = rate_plan(h, 32768, 64, 0, false);
  const Rates rates = measure(h, plan, "J1", 32768, 64);
  require(h, "J1 build", rates.build, 3.4, "tuples per cycle");
}

void test_rate_j2(Harness& h) {
  fixed_fabric(h);
  start_engine(h);
  Plan plan = rate_plan(h, 16384, 262144, 0, true);
  const Rates rates = measure(h, plan, "J2", 16384, 262144);
  require(h, "J2 probe", rates.probe, 1.8, "records per cycle");
}

void test_rate_j3(Harness& h) {
  fixed_fabric(h);
  start_engine(h);
  Plan plan = rate_plan(h, 16384, 262144, 0, false);
  const Rates rates = measure(h, plan, "J3", 16384, 262144);
  require(h, "J3 probe", rates.probe, 3.4, "probe tuples per cycle");
}

void test_rate_j4(Harness& h) {
  fixed_fabric(h);
  start_engine(h);
  Plan plan = rate_plan(h, 4096, 16384, 3, true);
  const Rates rates = measure(h, plan, "J4", 4096, 16384.0 * 128);
  require(h, "J4 probe", rates.probe, 28.8, "bytes written per cycle");
}

// J1's build and J3's probe, dense and then chained
void test_rate_j5(Harness& h) {
  fixed_fabric(h);
  start_engine(h);
  Plan dense = rate_plan(h, 32768, 262144, 0, false);
  const Rates base = measure(h, dense, "J5 dense", 32768, 262144);

  Rates chained[2];
  const unsigned codes[2] = {4, 0};
  for (unsigned k = 0; k < 2; ++k) {
    Plan plan = rate_plan(h, 32768, 262144, 0, false);
    plan.build.chain = plan.probe.chain = true;
    plan.build.chain_spec.size_code = plan.probe.chain_spec.size_code = codes[k];
    chained[k] = measure(h, plan, k ? "J5 4 KB pages" : "J5 64 KB pages", 32768, 262144);
  }
  progress(format("J5 4 KB pages: build at %.1f%% and probe at %.1f%% of the dense figures (measured only)",
                  100 * chained[1].build / base.build, 100 * chained[1].probe / base.probe));
  require(h, "J5 64 KB build, share of dense", chained[0].build / base.build, 0.95, "");
  require(h, "J5 64 KB probe, share of dense", chained[0].probe / base.probe, 0.95, "");
}

const tb::RegisterTests registration{
    {"rate_j1", "build rate of 8-byte tuples", test_rate_j1},
    {"rate_j2", "probe rate with one match per probe", test_rate_j2},
    {"rate_j3", "probe rate with no matches", test_rate_j3},
    {"rate_j4", "write rate of 64-byte tuples", test_rate_j4},
    {"rate_j5", "chained sources against dense ones", test_rate_j5},
};

}  // namespace

}  // namespace bp
