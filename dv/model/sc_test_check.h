/* Checks of the model self-tests */
#ifndef SC_TEST_CHECK_H
#define SC_TEST_CHECK_H

#include <stdio.h>
#include <stdlib.h>

static int checks;

#define CHECK(cond, ...)                          \
  do {                                            \
    checks++;                                     \
    if (!(cond)) {                                \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                        \
      printf("\n");                               \
      exit(1);                                    \
    }                                             \
  } while (0)

#define CHECK_EQ(actual, expected)                                                     \
  CHECK((long long)(actual) == (long long)(expected), "%s = 0x%llx, expected 0x%llx", \
        #actual, (unsigned long long)(actual), (unsigned long long)(expected))

#endif
