#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_env.h"

using namespace tb;

namespace {

void usage()
{
  std::printf(
      "usage: tb_top --test NAME [--seed N] [--core-ps PS] [--smp-ps PS] [--smp-phase-ps PS]\n"
      "              [--length-ms MS] [--no-backpressure] [--verbose] [--coverage-file PATH]\n"
      "              [+plusargs]\n"
      "       tb_top --list [--ci]\n");
}

uint64_t number(const char* text)
{
  char* end = nullptr;
  uint64_t value = std::strtoull(text, &end, 0);
  if (!end || *end) {
    std::fprintf(stderr, "bad number '%s'\n", text);
    std::exit(2);
  }
  return value;
}

// Writes the model's coverage as the test ends, also when a check throws, while the model is
// still alive.
class CoverageWriter {
 public:
  CoverageWriter(Env& env, const std::string& path) : env_(env), path_(path) {}
  ~CoverageWriter()
  {
#if VM_COVERAGE
    if (!path_.empty()) env_.sim().top().contextp()->coveragep()->write(path_);
#endif
  }

 private:
  Env& env_;
  std::string path_;
};

}  // namespace

int main(int argc, char** argv)
{
  Options options;
  bool list = false, ci_only = false;
  std::string coverage_file;
  for (int k = 1; k < argc; k++) {
    std::string arg = argv[k];
    auto value = [&]() -> const char* {
      if (k + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++k];
    };
    if (arg == "--test") options.test = value();
    else if (arg == "--seed") {
      options.seed = number(value());
      options.seed_given = true;
    } else if (arg == "--core-ps") options.clocks.core_ps = number(value());
    else if (arg == "--smp-ps") options.clocks.smp_ps = number(value());
    else if (arg == "--smp-phase-ps") options.clocks.smp_phase_ps = number(value());
    else if (arg == "--length-ms") options.length_ms = std::atof(value());
    else if (arg == "--no-backpressure") options.backpressure = false;
    else if (arg == "--verbose") options.verbose = true;
    else if (arg == "--coverage-file") coverage_file = value();
    else if (arg == "--list") list = true;
    else if (arg == "--ci") ci_only = true;
    else if (arg[0] == '+') options.plusargs.push_back(arg);
    else {
      usage();
      return 2;
    }
  }

  if (!coverage_file.empty() && !VM_COVERAGE) {
    std::fprintf(stderr, "--coverage-file needs a harness built with coverage\n");
    return 2;
  }

  if (list) {
    for (const auto& test : registry())
      if (!ci_only || test.ci) std::printf("%s\n", test.name.c_str());
    return 0;
  }

  const TestCase* found = nullptr;
  for (const auto& test : registry())
    if (test.name == options.test) found = &test;
  if (!found) {
    std::fprintf(stderr, "unknown test '%s'\n", options.test.c_str());
    usage();
    return 2;
  }
  if (!options.seed_given) options.seed = found->seed;

  auto wall_start = std::chrono::steady_clock::now();
  bool pass = false;
  std::string reason;
  uint64_t sim_ps = 0;
  try {
    Env env(options);
    CoverageWriter coverage(env, coverage_file);
    found->body(env);
    env.collect_ring_errors();
    sim_ps = env.sim().now_ps();
    pass = env.failures() == 0;
    if (!pass) reason = strf("%u errors, first: %s", env.failures(), env.messages().front().c_str());
  } catch (const Fatal& error) {
    reason = error.what();
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  }
  double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();

  std::printf("%s %s seed=0x%llx NUM_STREAMS=%d sim=%.3f us wall=%.1f s%s%s\n", pass ? "PASS" : "FAIL",
              options.test.c_str(), (unsigned long long)options.seed, NUM_STREAMS, double(sim_ps) * 1e-6, wall,
              reason.empty() ? "" : ": ", reason.c_str());
  return pass ? 0 : 1;
}
