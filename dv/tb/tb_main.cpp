#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <sstream>
#include <string>
#include <vector>

#include "cover_points.h"
#include "registry.h"
#include "sampler_monitor.h"

namespace kb {

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

std::string TestContext::plusarg(const std::string& name, const std::string& fallback) const {
  const std::string prefix = "+" + name + "=";
  for (const auto& argument : options.plusargs)
    if (argument.compare(0, prefix.size(), prefix) == 0) return argument.substr(prefix.size());
  return fallback;
}

uint64_t TestContext::plusarg_number(const std::string& name, uint64_t fallback) const {
  const std::string value = plusarg(name);
  return value.empty() ? fallback : std::strtoull(value.c_str(), nullptr, 0);
}

}  // namespace kb

namespace {

uint64_t name_seed(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (char character : name) hash = (hash ^ static_cast<uint8_t>(character)) * 1099511628211ull;
  return (hash % 1000000) + 1;
}

bool in_group(const kb::TestCase& test, const std::string& group) {
  std::istringstream groups(test.groups);
  std::string word;
  while (groups >> word)
    if (word == group) return true;
  return false;
}

std::string plusarg_value(const std::vector<std::string>& plusargs, const std::string& name) {
  const std::string prefix = "+" + name + "=";
  for (const auto& argument : plusargs)
    if (argument.compare(0, prefix.size(), prefix) == 0) return argument.substr(prefix.size());
  return "";
}

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> parts;
  std::string part;
  std::istringstream stream(text);
  while (std::getline(stream, part, ','))
    if (!part.empty()) parts.push_back(part);
  return parts;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> plusargs;
  std::string selection = "@ci";
  std::string skipped;
  bool stop_on_fail = false;
  std::string seed_text;
  bool list = false;
  for (int index = 1; index < argc; ++index) {
    const std::string argument = argv[index];
    if (argument == "--list") {
      list = true;
    } else if (argument == "--test" && index + 1 < argc) {
      selection = argv[++index];
    } else if (argument == "--seed" && index + 1 < argc) {
      seed_text = argv[++index];
    } else if (argument.compare(0, 6, "+test=") == 0) {
      selection = argument.substr(6);
    } else if (argument == "+stop_on_fail") {
      stop_on_fail = true;
    } else if (argument.compare(0, 6, "+skip=") == 0) {
      skipped = argument.substr(6);
    } else if (argument.compare(0, 6, "+seed=") == 0) {
      seed_text = argument.substr(6);
    } else if (argument[0] == '+') {
      plusargs.push_back(argument);
    } else {
      std::fprintf(stderr, "unknown argument %s\n", argument.c_str());
      return 2;
    }
  }

  auto& registry = kb::test_registry();
  if (list) {
    for (const auto& test : registry) std::printf("%-40s %s\n", test.name.c_str(), test.groups.c_str());
    return 0;
  }

  std::vector<const kb::TestCase*> selected;
  for (const auto& item : split(selection)) {
    bool found = false;
    for (const auto& test : registry) {
      const bool match = item == "all" || (item[0] == '@' && in_group(test, item.substr(1))) ||
                         item == test.name;
      bool skip = false;
      for (const auto& excluded : split(skipped))
        skip = skip || (excluded[0] == '@' && in_group(test, excluded.substr(1))) || excluded == test.name;
      if (match && skip) {
        found = true;
      } else if (match) {
        selected.push_back(&test);
        found = true;
      }
    }
    if (!found) {
      std::printf("no test matches %s\n", item.c_str());
      std::printf("top: 0 passed, 1 failed\n");
      return 1;
    }
  }

  unsigned passed = 0;
  unsigned failed = 0;
  for (const kb::TestCase* test : selected) {
    kb::TestContext context;
    context.options.name = test->name;
    context.options.seed = seed_text.empty() ? name_seed(test->name)
                                             : std::strtoull(seed_text.c_str(), nullptr, 0);
    context.options.plusargs = plusargs;
    context.options.random_init = context.plusarg_number("random_init", 1) != 0;
    context.options.trace_file = context.plusarg("trace");
    std::printf("test %s seed %" PRIu64 "\n", test->name.c_str(), context.options.seed);
    std::fflush(stdout);
    kb::CoverPoints::instance().begin_test(test->name);
    kb::SamplerMonitor::instance().begin(&context.log);
    try {
      test->body(context);
    } catch (const std::exception& exception) {
      context.log.error("exception: %s", exception.what());
    }
    kb::SamplerMonitor::instance().end();
    if (context.log.failed()) {
      ++failed;
      std::printf("FAIL %s seed %" PRIu64 ": %s\n", test->name.c_str(), context.options.seed,
                  context.log.first_error().c_str());
      if (stop_on_fail) break;
    } else {
      ++passed;
      std::printf("PASS %s\n", test->name.c_str());
    }
    std::fflush(stdout);
  }
  // the blended samples for the double-precision check
  const kb::SamplerMonitor& sampler = kb::SamplerMonitor::instance();
  std::printf("sampler monitor: %llu outputs paired with their inputs, %llu samples checked, %llu channels "
              "of blended samples kept\n",
              static_cast<unsigned long long>(sampler.paired()), static_cast<unsigned long long>(sampler.checked()),
              static_cast<unsigned long long>(sampler.recorded()));
  const std::string sampler_out = plusarg_value(plusargs, "sampler_out");
  if (!sampler_out.empty() && !sampler.write_table(sampler_out)) {
    std::printf("FAIL sampler table: cannot write %s\n", sampler_out.c_str());
    ++failed;
  }

  // the test plan's bins over every test of this run
  const kb::CoverPoints& cover = kb::CoverPoints::instance();
  unsigned bins_hit = 0;
  for (const std::string& bin : cover.bins()) bins_hit += cover.count(bin) != 0;
  std::printf("cover points: %u of %zu bins hit\n", bins_hit, cover.bins().size());
  for (const std::string& bin : cover.undefined()) {
    std::printf("FAIL cover points: bin %s is not defined\n", bin.c_str());
    ++failed;
  }
  const std::string cover_out = plusarg_value(plusargs, "cover_out");
  if (!cover_out.empty() && !cover.write(cover_out)) {
    std::printf("FAIL cover points: cannot write %s\n", cover_out.c_str());
    ++failed;
  }
  const std::string cover_tests = plusarg_value(plusargs, "cover_tests");
  if (!cover_tests.empty() && !cover.write_tests(cover_tests)) {
    std::printf("FAIL cover points: cannot write %s\n", cover_tests.c_str());
    ++failed;
  }
  std::printf("top: %u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
