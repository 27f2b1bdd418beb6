/* Memory BIST model internals */
#ifndef SC_MBIST_INTERNAL_H
#define SC_MBIST_INTERNAL_H

#include "sc_mbist_model.h"

/* Fail words of the last testbench run */
const struct sc_mbist_result *sc_mbist_last_result(void);
int sc_mbist_run_config(const int *handles, const struct sc_mbist_config *config);

#endif
