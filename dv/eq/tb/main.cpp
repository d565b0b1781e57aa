#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "tb.h"
#include "verilated.h"

namespace eq {

namespace {

struct Failures {
  int count = 0;
  std::string first;
};
Failures* g_failures = nullptr;
constexpr int kPrintedFailures = 10;

unsigned build_flag() {
#if EQ_CFG_ID == 0
  return EQ_CFG_DEFAULT;
#elif EQ_CFG_ID == 1
  return EQ_CFG_SMALL;
#else
  return EQ_CFG_LARGE;
#endif
}

bool selected(const TestInfo& t, const std::vector<std::string>& names) {
  if (!names.empty()) {
    for (const auto& n : names)
      if (n == t.name) return true;
    return false;
  }
  return !(t.flags & kCfgMask) || (t.flags & build_flag());
}

uint64_t name_hash(const char* s) {
  uint64_t h = 1469598103934665603ull;
  for (; *s; ++s) h = (h ^ static_cast<unsigned char>(*s)) * 1099511628211ull;
  return h;
}

}  // namespace

bool check_fail(const char* file, int line, const char* fmt, ...) {
  char msg[512];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(msg, sizeof msg, fmt, ap);
  va_end(ap);
  const char* base = std::strrchr(file, '/');
  base = base ? base + 1 : file;
  char full[640];
  std::snprintf(full, sizeof full, "%s:%d: %s", base, line, msg);
  if (g_failures) {
    if (g_failures->count == 0) g_failures->first = full;
    if (g_failures->count < kPrintedFailures) std::printf("  %s\n", full);
    if (g_failures->count == kPrintedFailures) std::printf("  (further failures not printed)\n");
    ++g_failures->count;
  } else {
    std::printf("  %s (outside a test)\n", full);
  }
  return false;
}

std::vector<TestInfo>& registry() {
  static std::vector<TestInfo> r;
  return r;
}

Registrar::Registrar(const char* name, unsigned flags, TestFn fn) {
  registry().push_back(TestInfo{name, flags, fn});
}

}  // namespace eq

int main(int argc, char** argv) {
  using namespace eq;
  uint64_t seed = 1;
  bool list = false;
  uint64_t cycle_limit = 2000000;
  int shard = 0;
  int shards = 1;
  std::vector<std::string> names;

  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    auto value = [&](const char* opt) -> const char* {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "missing value for %s\n", opt);
        std::exit(2);
      }
      return argv[++i];
    };
    if (a == "--seed") {
      seed = std::strtoull(value("--seed"), nullptr, 0);
    } else if (a == "--test") {
      std::string s = value("--test");
      size_t p = 0;
      while (p <= s.size()) {
        const size_t q = s.find(',', p);
        const std::string n = s.substr(p, q == std::string::npos ? std::string::npos : q - p);
        if (!n.empty()) names.push_back(n);
        if (q == std::string::npos) break;
        p = q + 1;
      }
    } else if (a == "--list") {
      list = true;
    } else if (a == "--shard") {
      const char* v = value("--shard");
      if (std::sscanf(v, "%d/%d", &shard, &shards) != 2 || shards < 1 || shard < 0 ||
          shard >= shards) {
        std::fprintf(stderr, "--shard needs k/n with 0 <= k < n\n");
        return 2;
      }
    } else if (a == "--cycle-limit") {
      cycle_limit = std::strtoull(value("--cycle-limit"), nullptr, 0);
    } else if (a.rfind("+verilator", 0) == 0) {
      // passed through to the verilated context
    } else {
      std::fprintf(stderr, "unknown option %s\n", a.c_str());
      return 2;
    }
  }
  if (seed == 0) seed = 1;

  auto& tests = registry();
  if (list) {
    for (const auto& t : tests) std::printf("%s\n", t.name);
    return 0;
  }
  for (const auto& n : names) {
    bool found = false;
    for (const auto& t : tests) found |= (n == t.name);
    if (!found) {
      std::printf("FAIL %s: no such test\n", n.c_str());
      std::printf("0 passed, 1 failed\n");
      return 1;
    }
  }

  std::printf("build NUM_CH=%d IN_W=%d EQ_SHAPES=%d BASIS_TAPS=%d seed=%llu\n", EQ_NUM_CH,
              EQ_IN_W, EQ_SHAPES_N, EQ_BASIS_TAPS, static_cast<unsigned long long>(seed));
  std::fflush(stdout);

  int passed = 0;
  int failed = 0;
  int position = 0;
  for (const auto& t : tests) {
    if (!selected(t, names)) continue;
    if (position++ % shards != shard) continue;
    Failures f;
    g_failures = &f;
    const uint64_t test_seed = seed * 0x9E3779B97F4A7C15ull ^ name_hash(t.name);
    // fresh context and model per test, random initial state from the test's own seed
    {
      auto ctx = std::make_unique<VerilatedContext>();
      ctx->commandArgs(argc, argv);
      ctx->fatalOnError(false);
      ctx->randReset(2);
      ctx->randSeed(static_cast<int>(test_seed & 0x7FFFFFFF) | 1);
      std::unique_ptr<Tb> tb;
      try {
        tb = std::make_unique<Tb>(ctx.get(), test_seed, cycle_limit);
        t.fn(*tb);
      } catch (const TestAbort&) {
        if (f.count == 0) check_fail(__FILE__, __LINE__, "test aborted");
      } catch (const std::exception& e) {
        check_fail(__FILE__, __LINE__, "exception: %s", e.what());
      }
    }
    g_failures = nullptr;
    if (f.count == 0) {
      ++passed;
      std::printf("PASS %s\n", t.name);
    } else {
      ++failed;
      std::printf("FAIL %s: %s\n", t.name, f.first.c_str());
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return (failed == 0 && (passed > 0 || shards > 1)) ? 0 : 1;
}
