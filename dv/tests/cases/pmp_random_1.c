// pmp_random_1.c: the random PMP program (pmp_random.h) on generator seed 1.
#define PR_SEED 0x1d872b41U
#include "pmp_random.h"
