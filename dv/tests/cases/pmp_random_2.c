// pmp_random_2.c: the random PMP program (pmp_random.h) on generator seed 2.
#define PR_SEED 0x9e3779b9U
#include "pmp_random.h"
