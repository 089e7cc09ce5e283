#include <string.h>

#include "cqf_dpi.h"
#include "cqf_tests.h"

/* TEST COV1: EGRESS TIMESTAMPS WITH THE TAG OF THE FRAME BEFORE */
static void test_ul_ts_stale(void) {
  /* Split packets leave back to back, so a repeated tag comes back while
     the frame before is still young. */
  ul_sc.ts_stale_every = 2;
  run_ul_scenario("ul_mtu_split");
}

/* TEST LIST */
static const struct {
  const char *name;
  void (*run)(void);
} cov_tests[] = {
    {"ul_ts_stale", test_ul_ts_stale},
};

int run_scenario_cov(const char *name) {
  for (unsigned i = 0; i < sizeof(cov_tests) / sizeof(cov_tests[0]); i++) {
    if (strcmp(name, cov_tests[i].name) == 0) {
      cov_tests[i].run();
      return 1;
    }
  }
  return 0;
}
