/* Memory BIST run control */

#include <stdlib.h>
#include <string.h>

#include "sc_mbist_model.h"

static int selected(int mem_select, int mem) { return (mem_select >> mem) & 1; }

/* Result of a complete run 1 and the verify selection, memory by memory */
void sc_mbist_decide(int mem_select, int repair_enable, const int *fail_count,
                     const struct sc_mbist_bira *bira, struct sc_mbist_outcome *outcome) {
  outcome->verify_select = 0;
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    outcome->fail_count[m] = fail_count[m];
    outcome->overflow[m] = 0;
    outcome->new_repair[m] = 0;
    outcome->repair[m] = bira[m].initial;
    if (!selected(mem_select, m)) {
      outcome->result[m] = SC_MBIST_RESULT_NOT_RUN;
      continue;
    }
    outcome->overflow[m] = sc_mbist_bira_all_overflow(&bira[m]);

    /* Repair each memory on its own; an unrepairable one keeps its word */
    if (fail_count[m] == 0) {
      outcome->result[m] = SC_MBIST_RESULT_PASS;
    } else if (outcome->overflow[m] || !repair_enable || !sc_mbist_bira_adds_spares(&bira[m])) {
      outcome->result[m] = SC_MBIST_RESULT_FAIL;
    } else {
      outcome->verify_select |= 1 << m;
      outcome->repair[m] = sc_mbist_bira_result(&bira[m]);
      outcome->new_repair[m] = 1;
      outcome->result[m] = SC_MBIST_RESULT_REPAIRED;
    }
  }
}

/* Fail words of run 1 of the last testbench session */
static struct sc_mbist_result run_fails;

static int reserve(struct sc_mbist_result *result, long long words) {
  if (result->capacity >= words) return 0;
  free(result->fails);
  result->fails = (struct sc_mbist_fail *)malloc((size_t)words * sizeof(struct sc_mbist_fail));
  result->capacity = result->fails ? words : 0;
  return result->fails ? 0 : -1;
}

/* Operations issued in a pass when the abort leaves limit of them, or -1 for all */
static long long pass_limit(long long abort_after, long long before) {
  if (abort_after < 0) return -1;
  return abort_after > before ? abort_after - before : 0;
}

/* Whether every operation of a memory lies within the first limit of a pass */
static int mem_complete(const struct sc_mbist_config *config, int mem, long long limit) {
  struct sc_mbist_config through = *config;
  if (limit < 0) return 1;
  through.mem_select = config->mem_select & ((2 << mem) - 1);
  return sc_mbist_stream_length(&through) <= limit;
}

int sc_mbist_session_run(const int *handles, const struct sc_mbist_config *config,
                         int repair_enable, const uint64_t *initial, long long abort_after,
                         struct sc_mbist_outcome *outcome) {
  struct sc_mbist_bira bira[SC_MBIST_NUM_MEMS];
  struct sc_mbist_result verify_fails;
  struct sc_mbist_config verify = *config;
  int counts[SC_MBIST_NUM_MEMS];
  long long limit;
  long long repairs[SC_MBIST_NUM_MEMS];

  memset(outcome, 0, sizeof(*outcome));
  outcome->run_ops = sc_mbist_stream_length(config);
  if (reserve(&run_fails, outcome->run_ops) < 0) return -1;

  /* Run 1 from the repair words in use, every fail word into its analysis */
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    sc_mbist_bira_init(&bira[m], m, initial[m]);
    if (selected(config->mem_select, m)) sc_mbist_mem_set_repair(handles[m], (long long)initial[m]);
  }
  limit = pass_limit(abort_after, 0);
  if (sc_mbist_march_limit(handles, config, limit, &run_fails) < 0) return -1;
  for (long long i = 0; i < run_fails.stored; i++)
    sc_mbist_bira_take(&bira[run_fails.fails[i].mem], run_fails.fails[i].row,
                       run_fails.fails[i].mask);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) counts[m] = run_fails.fail_count[m];
  outcome->first_fail_valid = run_fails.first_fail_valid;
  outcome->first_fail = run_fails.first_fail;

  /* An abort with run 1 not past its last operation: no soft repair */
  if (limit >= 0 && limit <= outcome->run_ops) {
    outcome->aborted = 1;
    outcome->run_ops = limit;
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
      outcome->fail_count[m] = counts[m];
      outcome->repair[m] = initial[m];
      if (!selected(config->mem_select, m)) continue;
      outcome->overflow[m] = sc_mbist_bira_all_overflow(&bira[m]);
      if (outcome->overflow[m])
        outcome->result[m] = SC_MBIST_RESULT_FAIL;
      else if (counts[m] != 0)
        outcome->result[m] = SC_MBIST_RESULT_ABORTED_FAILS;
      else if (mem_complete(config, m, limit))
        outcome->result[m] = SC_MBIST_RESULT_PASS;
      else
        outcome->result[m] = SC_MBIST_RESULT_ABORTED;
    }
  } else {
    sc_mbist_decide(config->mem_select, repair_enable, counts, bira, outcome);
  }

  /* Soft repair and the verify run over the repaired memories alone */
  if (outcome->verify_select != 0) {
    memset(&verify_fails, 0, sizeof(verify_fails));
    verify.mem_select = outcome->verify_select;
    outcome->verify_ops = sc_mbist_stream_length(&verify);
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
      if (selected(verify.mem_select, m))
        sc_mbist_mem_set_repair(handles[m], (long long)outcome->repair[m]);
    limit = pass_limit(abort_after, outcome->run_ops);
    if (sc_mbist_march_limit(handles, &verify, limit, &verify_fails) < 0) return -1;
    if (limit >= 0 && limit < outcome->verify_ops) {
      outcome->aborted = 1;
      outcome->verify_ops = limit;
    }
    outcome->first_fail_valid = verify_fails.first_fail_valid;
    outcome->first_fail_verify = 1;
    outcome->first_fail = verify_fails.first_fail;
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
      if (!selected(verify.mem_select, m)) continue;
      outcome->verify_count[m] = verify_fails.fail_count[m];
      if (verify_fails.fail_count[m] != 0)
        outcome->result[m] = SC_MBIST_RESULT_FAIL;
      else if (!mem_complete(&verify, m, limit))
        outcome->result[m] = SC_MBIST_RESULT_ABORTED_FAILS;
    }
  }

  /* Fault line and the record of the repair words in use */
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    if (outcome->result[m] == SC_MBIST_RESULT_FAIL ||
        outcome->result[m] == SC_MBIST_RESULT_ABORTED_FAILS)
      outcome->fault = 1;
    repairs[m] = (long long)outcome->repair[m];
  }
  sc_mbist_fuse_build(repairs, outcome->fuse);
  return 0;
}

/* One session for testbenches */
static struct sc_mbist_outcome dpi_outcome;

static int mem_ok(int mem) { return mem >= 0 && mem < SC_MBIST_NUM_MEMS; }

int sc_mbist_session(const int *handles, int mem_select, int algorithm, int background,
                     int row_fast, int addr_down, long long retention, int repair_enable,
                     const long long *initial, long long abort_after) {
  struct sc_mbist_config config;
  uint64_t words[SC_MBIST_NUM_MEMS];
  memset(&config, 0, sizeof(config));
  config.mem_select = mem_select;
  config.algorithm = algorithm;
  config.background = background;
  config.row_fast = row_fast;
  config.addr_down = addr_down;
  config.retention = retention;
  sc_mbist_algorithm_get(SC_MBIST_ALG_USER, &config.user);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) words[m] = (uint64_t)initial[m];
  return sc_mbist_session_run(handles, &config, repair_enable, words, abort_after, &dpi_outcome);
}

int sc_mbist_session_result(int mem) { return mem_ok(mem) ? dpi_outcome.result[mem] : 0; }
int sc_mbist_session_fail_count(int mem) { return mem_ok(mem) ? dpi_outcome.fail_count[mem] : 0; }
int sc_mbist_session_verify_count(int mem) {
  return mem_ok(mem) ? dpi_outcome.verify_count[mem] : 0;
}
int sc_mbist_session_overflow(int mem) { return mem_ok(mem) ? dpi_outcome.overflow[mem] : 0; }
int sc_mbist_session_new_repair(int mem) { return mem_ok(mem) ? dpi_outcome.new_repair[mem] : 0; }
long long sc_mbist_session_repair(int mem) {
  return mem_ok(mem) ? (long long)dpi_outcome.repair[mem] : 0;
}
int sc_mbist_session_verify_select(void) { return dpi_outcome.verify_select; }
int sc_mbist_session_aborted(void) { return dpi_outcome.aborted; }
int sc_mbist_session_fault(void) { return dpi_outcome.fault; }
long long sc_mbist_session_ops(int verify) {
  return verify ? dpi_outcome.verify_ops : dpi_outcome.run_ops;
}

static void fail_out(const struct sc_mbist_fail *fail, int *mem, int *row, int *col,
                     long long *mask, int *element, int *op) {
  *mem = fail->mem;
  *row = fail->row;
  *col = fail->col;
  *mask = (long long)fail->mask;
  *element = fail->element;
  *op = fail->op;
}

int sc_mbist_session_first_fail(int *verify, int *mem, int *row, int *col, long long *mask,
                                int *element, int *op) {
  *verify = dpi_outcome.first_fail_verify;
  fail_out(&dpi_outcome.first_fail, mem, row, col, mask, element, op);
  return dpi_outcome.first_fail_valid;
}

long long sc_mbist_session_fail_words(void) { return run_fails.stored; }

int sc_mbist_session_fail(long long index, int *mem, int *row, int *col, long long *mask,
                          int *element, int *op) {
  if (index < 0 || index >= run_fails.stored) return 0;
  fail_out(&run_fails.fails[index], mem, row, col, mask, element, op);
  return 1;
}

void sc_mbist_session_fuse(int *words) {
  for (int k = 0; k < SC_MBIST_FUSE_WORDS; k++) words[k] = dpi_outcome.fuse[k];
}
