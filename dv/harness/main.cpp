// Harness entry: blw_harness TEST [+seed=N] [+outdir=DIR] [+other=value]
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "harness.h"
#include "svdpi.h"
#include "tests.h"
#include "tests_acoustic.h"
#include "tests_accuracy.h"
#include "tests_audit.h"
#include "tests_binaural.h"
#include "tests_host.h"
#include "tests_link.h"
#include "tests_reset.h"

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  blw::HarnessOptions options;
  for (int i = 1; i < argc; ++i) {
    const std::string text = argv[i];
    options.args.push_back(text);
    if (text.rfind("+test=", 0) == 0) options.test = text.substr(6);
    else if (text.rfind("+seed=", 0) == 0) options.seed = static_cast<uint32_t>(std::stoul(text.substr(6)));
    else if (text.rfind("+outdir=", 0) == 0) options.out_dir = text.substr(8);
    else if (text == "+verbose") options.verbose = true;
    else if (text[0] != '+' && text[0] != '-' && options.test.empty()) options.test = text;
  }
  std::vector<blw::TestEntry> entries = blw::test_table();
  entries.insert(entries.end(), blw::feature_test_table().begin(), blw::feature_test_table().end());
  entries.insert(entries.end(), blw::accuracy_test_table().begin(), blw::accuracy_test_table().end());
  entries.insert(entries.end(), blw::audit_test_table().begin(), blw::audit_test_table().end());
  entries.insert(entries.end(), blw::host_test_table().begin(), blw::host_test_table().end());
  entries.insert(entries.end(), blw::binaural_test_table().begin(), blw::binaural_test_table().end());
  entries.insert(entries.end(), blw::acoustic_test_table().begin(), blw::acoustic_test_table().end());
  entries.insert(entries.end(), blw::link_test_table().begin(), blw::link_test_table().end());
  entries.insert(entries.end(), blw::reset_test_table().begin(), blw::reset_test_table().end());
  for (auto& entry : entries) {
    if (options.test != entry.name) continue;
    options.max_cycles = entry.watchdog_cycles;
    for (auto& text : options.args)
      if (text.rfind("+max_cycles=", 0) == 0) options.max_cycles = std::stoull(text.substr(12));
    blw::Harness harness(options);
    if (harness.arg("dump_scopes", "") == "1") harness.context->scopesDump();
    const std::string probe = harness.arg("probe_scope", "");
    if (!probe.empty()) std::printf("scope %s: %s\n", probe.c_str(), svGetScopeFromName(probe.c_str()) ? "found" : "missing");
    std::printf("TEST %s seed %u\n", entry.name, options.seed);
    try {
      entry.body(harness);
    } catch (const blw::TestAbort& abort) {
      harness.expect(false, "aborted: " + abort.reason);
    }
    return harness.finish();
  }
  std::printf("FAIL %s: no such test\n", options.test.c_str());
  return 2;
}
