/* =============================================================================
 * test_util.h  Check macros of the model self-tests
 * ============================================================================= */

#ifndef TEST_UTIL_H
#define TEST_UTIL_H

#include <stdio.h>

static int test_passed;
static int test_failed;

#define CHECK(condition)                                                  \
  do {                                                                    \
    if (condition) {                                                      \
      test_passed++;                                                      \
    } else {                                                              \
      test_failed++;                                                      \
      printf("%s:%d: check failed: %s\n", __FILE__, __LINE__, #condition); \
    }                                                                     \
  } while (0)

#define CHECK_EQ(got, expect)                                                        \
  do {                                                                               \
    long long got_value = (long long)(got);                                          \
    long long expect_value = (long long)(expect);                                    \
    if (got_value == expect_value) {                                                 \
      test_passed++;                                                                 \
    } else {                                                                         \
      test_failed++;                                                                 \
      printf("%s:%d: %s = %lld, expected %lld\n", __FILE__, __LINE__, #got, got_value, \
             expect_value);                                                          \
    }                                                                                \
  } while (0)

static int test_summary(const char *name)
{
  printf("%s: %d passed, %d failed\n", name, test_passed, test_failed);
  return test_failed ? 1 : 0;
}

#endif
