/* IEEE 1687 network model and retargeter self-test */

#define _POSIX_C_SOURCE 200809L

#include <dirent.h>
#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_ijtag_model.h"
#include "sc_tap_model.h"
#include "sc_test_check.h"

#define IDCODE_VALUE 0x1a5cc54b
#define MAX_FILES 64
#define RANDOM_SEED 1687
#define RANDOM_GROUPS 400

/* Scan a vector through the cycle-level network; bit i leaves and lands at position i */
static void net_scan(struct sc_ijtag_net *net, int length, uint64_t tdi, uint64_t *tdo) {
  *tdo = 0;
  sc_ijtag_net_capture(net);
  for (int i = 0; i < length; i++) {
    *tdo |= (uint64_t)sc_ijtag_net_tdo(net) << i;
    sc_ijtag_net_shift(net, (int)((tdi >> i) & 1u));
  }
  sc_ijtag_net_update(net);
}

static int path_length(const struct sc_ijtag_net *net) {
  struct sc_ijtag_cell cells[SC_IJTAG_PATH_MAX];
  return sc_ijtag_net_path(net, cells, SC_IJTAG_PATH_MAX);
}

/* Paths and captures worked out by hand from the topology table */
static void test_network(void) {
  struct sc_ijtag_net net;
  struct sc_ijtag_cell cells[SC_IJTAG_PATH_MAX];
  uint64_t tdo;
  int length;
  printf("network: paths and captures\n");

  /* After reset the path is SIB_EXT and SIB_MBIST, SIB_MBIST next to TDO */
  sc_ijtag_net_power_on(&net);
  length = sc_ijtag_net_path(&net, cells, SC_IJTAG_PATH_MAX);
  CHECK_EQ(length, 2);
  CHECK_EQ(cells[0].sib, 9);
  CHECK_EQ(cells[1].sib, 0);
  net_scan(&net, 2, 0x2, &tdo);
  CHECK_EQ(tdo, 0);
  CHECK_EQ(net.update[0], 1);
  CHECK_EQ(net.update[9], 0);

  /* SIB_EXT open: SIB_INST0 next to TDI, then SIB_EXT and SIB_MBIST */
  length = sc_ijtag_net_path(&net, cells, SC_IJTAG_PATH_MAX);
  CHECK_EQ(length, 10);
  CHECK_EQ(cells[0].sib, 9);
  CHECK_EQ(cells[1].sib, 0);
  for (int k = 0; k < 8; k++) {
    CHECK_EQ(cells[9 - k].sib, 1 + k);
  }

  /* Capture shows SIB_EXT open; open SIB_INST3 (position 6) and keep SIB_EXT */
  net_scan(&net, 10, 0x042, &tdo);
  CHECK_EQ(tdo, 0x002);
  CHECK_EQ(net.update[4], 1);
  length = sc_ijtag_net_path(&net, cells, SC_IJTAG_PATH_MAX);
  CHECK_EQ(length, 22);
  CHECK_EQ(cells[6].sib, 4);
  for (int bit = 0; bit < 12; bit++) {
    CHECK_EQ(cells[7 + bit].port, 3);
    CHECK_EQ(cells[7 + bit].bit, bit);
    CHECK_EQ(cells[7 + bit].segment, -1);
  }
  CHECK_EQ(cells[19].sib, 3);
  CHECK_EQ(cells[21].sib, 1);

  /* Write 0xa5c into INST3; the capture is still the reset value */
  {
    uint64_t tdi = 0x2 | (1u << 6) | (0xa5cull << 7);
    net_scan(&net, 22, tdi, &tdo);
    CHECK_EQ(tdo, 0x2 | (1u << 6));
    CHECK_EQ(net.tdr_update[3], 0xa5c);
    CHECK_EQ(net.tdr_count[3], 1);
  }

  /* Next capture: update XOR the low 12 bits of the key times one */
  net_scan(&net, 22, 0, &tdo);
  CHECK_EQ((tdo >> 7) & 0xfff, 0xa5c ^ 0xc15);
  CHECK_EQ(net.tdr_count[3], 2);
  CHECK_EQ(net.update[0], 0);
  CHECK_EQ(net.update[4], 0);

  /* The scan closed everything: two bits again, INST3 kept its count */
  CHECK_EQ(path_length(&net), 2);
  net_scan(&net, 2, 0x2, &tdo);
  CHECK_EQ(path_length(&net), 10);
  CHECK_EQ(net.tdr_count[3], 2);
  CHECK_EQ(net.tdr_update[3], 0);

  /* A closed SIB_EXT keeps the leaf update cells */
  net_scan(&net, 10, 0x3fc, &tdo);
  CHECK_EQ(length = path_length(&net), 2);
  for (int k = 1; k < 9; k++) {
    CHECK_EQ(net.update[k], 1);
  }
  net_scan(&net, 2, 0x2, &tdo);
  CHECK_EQ(path_length(&net), 10 + 1 + 3 + 7 + 12 + 16 + 24 + 33 + 40);

  /* Scan input of port 0 is TDI, of port k the cell of SIB_INST(k-1) */
  CHECK_EQ(sc_ijtag_net_scan_input_port(&net, 0, 1), 1);
  CHECK_EQ(sc_ijtag_net_scan_input_port(&net, 0, 0), 0);
  net.shift[2] = 1;
  CHECK_EQ(sc_ijtag_net_scan_input_port(&net, 2, 0), 1);
}

/* Scan of the path with SIB_MBIST open and SIB_EXT closed: SIB_MBIST's cell
   next to TDO, the 48-bit TDR from bit 0, SIB_EXT next to TDI */
static uint64_t mbist_scan(struct sc_ijtag_net *net, int keep_open, uint64_t word) {
  uint64_t tdo;
  CHECK_EQ(path_length(net), 50);
  net_scan(net, 50, (uint64_t)(keep_open != 0) | (word << 1), &tdo);
  CHECK_EQ(tdo & 1u, 1);
  CHECK_EQ(tdo >> 49, 0);
  return (tdo >> 1) & sc_ijtag_int_mask(SC_IJTAG_INT_MBIST);
}

/* CRC-8/AUTOSAR check values of its specification, and the check field of
   the TDR worked out apart from the model */
static void test_check_field(void) {
  const int mbist = SC_IJTAG_INT_MBIST;
  printf("network: check field of the register-access TDR\n");
  CHECK_EQ(sc_ijtag_int_tdr[mbist].check_lsb, 40);
  CHECK_EQ(sc_ijtag_int_tdr[mbist].check_width, 8);
  CHECK_EQ(sc_ijtag_int_crc(mbist, 0x00000000u, 32), 0x12);
  CHECK_EQ(sc_ijtag_int_crc(mbist, 0xf20183u, 24), 0xc2);
  CHECK_EQ(sc_ijtag_int_crc(mbist, 0x0faa0055u, 32), 0xc6);
  CHECK_EQ(sc_ijtag_int_crc(mbist, 0x00ff5511u, 32), 0x77);
  CHECK_EQ(sc_ijtag_int_crc(mbist, 0x926b55u, 24), 0x33);
  CHECK_EQ(sc_ijtag_int_crc(mbist, 0xffffffffu, 32), 0x6c);
  CHECK_EQ(sc_ijtag_int_check(mbist, 0xc512345678ull), 0xc4);
  CHECK_EQ(sc_ijtag_int_check(mbist, 0x3f00000000ull), 0xc0);
  CHECK_EQ(sc_ijtag_int_check(mbist, 0x80ffffffffull), 0x19);
  CHECK_EQ(sc_ijtag_int_check(mbist, 0x5c0154012cull), 0x7d);

  /* An all-zero or all-one word never carries a matching check field */
  CHECK(sc_ijtag_int_check(mbist, 0) != 0, "all-zero word passes its check");
  CHECK(sc_ijtag_int_check(mbist, 0xffffffffffull) != 0xff, "all-one word passes its check");
}

/* Register-access TDR behind SIB_MBIST, worked out from the TDR format */
static void test_internal(void) {
  const int mbist = SC_IJTAG_INT_MBIST;
  const uint64_t ready = 1ull << 34;
  const uint64_t done = 1ull << 32;
  const uint64_t refused = 1ull << 33;
  const uint64_t tag = 1ull << 39;
  const uint64_t rejected = 1ull << 36;
  struct sc_ijtag_net net;
  struct sc_ijtag_int_state *tdr = &net.internal[mbist];
  struct sc_ijtag_cell cells[SC_IJTAG_PATH_MAX];
  uint64_t tdo;
  uint64_t captured;
  printf("network: register-access TDR behind SIB_MBIST\n");

  /* The table gives the TDR format */
  CHECK_EQ(SC_IJTAG_INT_COUNT, 1);
  CHECK_EQ(sc_ijtag_int_tdr[mbist].length, 48);
  CHECK_EQ(sc_ijtag_int_tdr[mbist].tag, 39);
  CHECK_EQ(sc_ijtag_int_tdr[mbist].write, 38);
  CHECK_EQ(sc_ijtag_int_tdr[mbist].word_lsb, 32);
  CHECK_EQ(sc_ijtag_int_tdr[mbist].rejected, 36);
  CHECK_EQ(sc_ijtag_int_word(mbist, 1, 1, 0x05, 0x12345678u),
           (0xc4ull << 40) | tag | (1ull << 38) | (5ull << 32) | 0x12345678u);

  /* Open SIB_MBIST: the TDR comes between SIB_MBIST's cell and SIB_EXT */
  sc_ijtag_model_attach(mbist, 1);
  sc_ijtag_net_power_on(&net);
  net_scan(&net, 2, 0x1, &tdo);
  CHECK_EQ(tdo, 0);
  CHECK_EQ(sc_ijtag_net_path(&net, cells, SC_IJTAG_PATH_MAX), 50);
  CHECK_EQ(cells[0].sib, 9);
  for (int bit = 0; bit < 48; bit++) {
    CHECK_EQ(cells[1 + bit].segment, mbist);
    CHECK_EQ(cells[1 + bit].bit, bit);
    CHECK_EQ(cells[1 + bit].port, -1);
  }
  CHECK_EQ(cells[49].sib, 0);

  /* A write with tag 1 is accepted; the capture before it shows the reset state */
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 1, 0x05, 0x12345678u));
  CHECK_EQ(captured, ready);
  CHECK_EQ(tdr->accesses, 1);
  CHECK_EQ(tdr->regs[5], 0x12345678u);
  CHECK_EQ(tdr->tag, 1);

  /* Shifting the same word back repeats nothing, and shows the write done */
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 1, 0x05, 0x12345678u));
  CHECK_EQ(captured, tag | ready | done);
  CHECK_EQ(tdr->accesses, 1);

  /* Another word with the accepted tag is no access either */
  mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 1, 0x05, 0xdeadbeefu));
  CHECK_EQ(tdr->accesses, 1);
  CHECK_EQ(tdr->regs[5], 0x12345678u);
  CHECK_EQ(tdr->last, sc_ijtag_int_word(mbist, 1, 1, 0x05, 0xdeadbeefu));

  /* A read with tag 0: the data come back in the next capture */
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 0, 0, 0x05, 0));
  CHECK_EQ(captured, tag | ready | done);
  CHECK_EQ(tdr->accesses, 2);
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 0, 0, 0x05, 0));
  CHECK_EQ(captured, ready | done | 0x12345678u);
  CHECK_EQ(tdr->accesses, 2);

  /* Closing SIB_MBIST with the TDR on the path updates it, but repeats nothing */
  mbist_scan(&net, 0, sc_ijtag_int_word(mbist, 0, 0, 0x05, 0));
  CHECK_EQ(tdr->accesses, 2);
  CHECK_EQ(path_length(&net), 2);
  CHECK_EQ(net.update[9], 0);

  /* A closed SIB_MBIST keeps the TDR out of every scan */
  net_scan(&net, 2, 0x0, &tdo);
  CHECK_EQ(tdr->accesses, 2);
  CHECK_EQ(tdr->rdata, 0x12345678u);

  /* A closing scan with a new tag issues its one access, since the TDR is still selected */
  net_scan(&net, 2, 0x1, &tdo);
  mbist_scan(&net, 0, sc_ijtag_int_word(mbist, 1, 1, 0x06, 0x0000abcdu));
  CHECK_EQ(tdr->accesses, 3);
  CHECK_EQ(tdr->regs[6], 0x0000abcdu);
  CHECK_EQ(tdr->rdata, 0);

  /* A refused word changes nothing and reads 0 */
  sc_ijtag_model_refuse_from(mbist, 0x30);
  net_scan(&net, 2, 0x1, &tdo);
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 0, 1, 0x31, 0x55555555u));
  CHECK_EQ(captured, tag | ready | done);
  CHECK_EQ(tdr->accesses, 4);
  CHECK_EQ(tdr->regs[0x31], 0);
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 0, 0x31, 0));
  CHECK_EQ(captured, ready | done | refused);
  CHECK_EQ(tdr->accesses, 5);
  sc_ijtag_model_refuse_from(mbist, SC_IJTAG_INT_WORDS);

  /* A TAP reset clears the TDR and the accepted tag, and keeps the registers */
  sc_ijtag_net_reset(&net);
  CHECK_EQ(tdr->tag, 0);
  CHECK_EQ(tdr->done, 0);
  CHECK_EQ(tdr->refused, 0);
  CHECK_EQ(tdr->last, 0);
  CHECK_EQ(tdr->regs[5], 0x12345678u);
  CHECK_EQ(tdr->accesses, 5);
  net_scan(&net, 2, 0x1, &tdo);
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 0, 0x06, 0));
  CHECK_EQ(captured, ready);
  CHECK_EQ(tdr->accesses, 6);
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 0, 0x06, 0));
  CHECK_EQ(captured, tag | ready | done | 0x0000abcdu);

  /* A word with a new tag and a corrupted check field is rejected and flagged
     in the next capture only */
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 0, 1, 0x06, 0x1u) ^ (1ull << 45));
  CHECK_EQ(tdr->accesses, 6);
  CHECK_EQ(tdr->rejections, 1);
  CHECK_EQ(tdr->tag, 1);
  CHECK_EQ(tdr->regs[6], 0x0000abcdu);
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 0, 0x06, 0));
  CHECK_EQ(captured, rejected | tag | ready | done | 0x0000abcdu);
  captured = mbist_scan(&net, 1, sc_ijtag_int_word(mbist, 1, 0, 0x06, 0));
  CHECK_EQ(captured, tag | ready | done | 0x0000abcdu);
  CHECK_EQ(tdr->rejections, 1);

  /* Every scan short of a full word, with ones shifted in, issues nothing. The
     ones reach the tag cell from 10 shifts on (SIB_EXT's cell comes first), so
     38 of the 48 counts are rejected and the rest repeat the accepted tag 0. */
  for (int count = 0; count < 48; count++) {
    unsigned before;
    sc_ijtag_net_power_on(&net);
    net_scan(&net, 2, 0x1, &tdo);
    sc_ijtag_net_capture(&net);
    for (int i = 0; i < count; i++) {
      sc_ijtag_net_shift(&net, 1);
    }
    before = tdr->rejections;
    sc_ijtag_net_update(&net);
    CHECK_EQ(tdr->accesses, 0);
    CHECK_EQ(tdr->tag, 0);
    CHECK_EQ(tdr->rejections - before, count >= 10 ? 1u : 0u);
    CHECK_EQ(tdr->rejected, count >= 10);
  }

  /* Unattached, the segment is a scan input tied to 0 and SIB_MBIST closes again */
  sc_ijtag_model_attach(mbist, 0);
  sc_ijtag_net_power_on(&net);
  net_scan(&net, 2, 0x1, &tdo);
  CHECK_EQ(path_length(&net), 2);
  net_scan(&net, 2, 0x3, &tdo);
  CHECK_EQ(tdo, 0x1);
  CHECK_EQ(net.update[9], 0);
  CHECK_EQ(net.update[0], 1);
  CHECK_EQ(tdr->accesses, 0);
  sc_ijtag_model_attach(mbist, 1);
}

/* One TCK period of the TAP model, returning TDO before the rising edge */
static int cycle(int tms, int tdi) {
  int word = sc_tap_model_expect();
  int tdo = (word & SC_TAP_EXP_TDO) != 0;
  sc_tap_model_rise(tms, tdi);
  sc_tap_model_fall(0);
  return tdo;
}

/* Walk the TAP model by the shortest TMS path */
static void goto_state(int target) {
  int distance[16];
  int previous[16];
  int via[16];
  int queue[16];
  int head = 0;
  int tail = 0;
  int path[16];
  int steps = 0;
  int start = sc_tap_model_state();
  for (int s = 0; s < 16; s++) {
    distance[s] = -1;
  }
  distance[start] = 0;
  queue[tail++] = start;
  while (head < tail) {
    int node = queue[head++];
    for (int tms = 0; tms < 2; tms++) {
      int next = sc_tap_model_next_state(node, tms);
      if (distance[next] < 0) {
        distance[next] = distance[node] + 1;
        previous[next] = node;
        via[next] = tms;
        queue[tail++] = next;
      }
    }
  }
  for (int node = target; node != start; node = previous[node]) {
    path[steps++] = via[node];
  }
  while (steps > 0) {
    cycle(path[--steps], 0);
  }
  CHECK_EQ(sc_tap_model_state(), target);
}

/* Shift and compare with the retargeter's expectation and the TAP model */
static int shift_compare(int bits, int leave) {
  int mismatches = 0;
  for (int i = 0; i < bits; i++) {
    int word = sc_tap_model_expect();
    int tdo;
    CHECK(word & SC_TAP_EXP_TDO_KNOWN, "TDO unknown in an IJTAG scan at bit %d", i);
    tdo = cycle(leave && i == bits - 1, sc_ijtag_rt_tdi(i));
    if (sc_ijtag_rt_care(i) && tdo != sc_ijtag_rt_expect(i)) {
      if (mismatches == 0) {
        printf("  line %d: bit %d of %d is %d, expected %d\n", sc_ijtag_rt_line(), i, bits, tdo,
               sc_ijtag_rt_expect(i));
      }
      mismatches++;
    }
  }
  return mismatches;
}

/* Scans that passed through the open memory BIST TDR */
static int mbist_scans;

/* Run every operation of one PDL file, or of a random stream, on the TAP model */
static int run_pdl(const char *path, int *scans) {
  int op;
  int mismatches = 0;
  int opened;
  sc_tap_model_init(IDCODE_VALUE);
  sc_ijtag_net_power_on(sc_ijtag_tap_net());
  cycle(0, 0);
  opened = path ? sc_ijtag_rt_open(path) : sc_ijtag_rt_open_random(RANDOM_SEED, RANDOM_GROUPS);
  if (opened) {
    printf("  %s\n", sc_ijtag_rt_message());
    return -1;
  }
  while ((op = sc_ijtag_rt_next()) != SC_IJTAG_OP_END) {
    switch (op) {
      case SC_IJTAG_OP_IR: {
        int code = sc_ijtag_rt_value();
        goto_state(SC_TAP_SHIFT_IR);
        for (int i = 0; i < 8; i++) {
          cycle(i == 7, (code >> i) & 1);
        }
        cycle(1, 0);
        cycle(0, 0);
        CHECK_EQ(sc_tap_model_ir(), code);
        break;
      }
      case SC_IJTAG_OP_DR:
        mbist_scans += sc_ijtag_net_int_selected(sc_ijtag_tap_net(), SC_IJTAG_INT_MBIST);
        goto_state(SC_TAP_SHIFT_DR);
        CHECK_EQ(sc_tap_model_dr_length(), sc_ijtag_rt_length());
        mismatches += shift_compare(sc_ijtag_rt_length(), 1);
        cycle(1, 0);
        cycle(0, 0);
        break;
      case SC_IJTAG_OP_DR_TRST:
      case SC_IJTAG_OP_DR_TMS_RESET:
        goto_state(SC_TAP_SHIFT_DR);
        mismatches += shift_compare(sc_ijtag_rt_abort_bit(), 0);
        if (op == SC_IJTAG_OP_DR_TRST) {
          sc_tap_model_trst();
        } else {
          for (int i = 0; i < 5; i++) {
            cycle(1, 0);
          }
          cycle(0, 0);
        }
        break;
      case SC_IJTAG_OP_TMS_RESET:
        for (int i = 0; i < 5; i++) {
          cycle(1, 0);
        }
        cycle(0, 0);
        break;
      case SC_IJTAG_OP_TRST:
        sc_tap_model_trst();
        break;
      case SC_IJTAG_OP_OTHER_DR:
        goto_state(SC_TAP_SHIFT_DR);
        for (int i = 0; i < sc_ijtag_rt_length(); i++) {
          cycle(i == sc_ijtag_rt_length() - 1, 0);
        }
        cycle(1, 0);
        cycle(0, 0);
        break;
      case SC_IJTAG_OP_IDLE:
        goto_state(SC_TAP_RUN_IDLE);
        for (int i = 0; i < sc_ijtag_rt_length(); i++) {
          cycle(0, 0);
        }
        break;
      case SC_IJTAG_OP_MESSAGE:
        printf("  %s\n", sc_ijtag_rt_message());
        break;
      case SC_IJTAG_OP_FLIP_UPDATE:
      case SC_IJTAG_OP_CHECK:
        break;
      default:
        printf("  %s\n", sc_ijtag_rt_message());
        return -1;
    }
  }
  *scans = sc_ijtag_rt_scans();
  return mismatches;
}

/* Every PDL case must run clean on the model */
static void test_cases(const char *dir, int *files, int *failed) {
  char names[MAX_FILES][256];
  int count = 0;
  DIR *folder = opendir(dir);
  struct dirent *entry;
  CHECK(folder != NULL, "cannot open %s", dir);
  while ((entry = readdir(folder)) && count < MAX_FILES) {
    size_t length = strlen(entry->d_name);
    if (length > 4 && strcmp(entry->d_name + length - 4, ".pdl") == 0) {
      snprintf(names[count++], sizeof(names[0]), "%s", entry->d_name);
    }
  }
  closedir(folder);
  qsort(names, (size_t)count, sizeof(names[0]), (int (*)(const void *, const void *))strcmp);
  for (int i = 0; i < count; i++) {
    char path[600];
    int scans = 0;
    int result;
    snprintf(path, sizeof(path), "%.300s/%.255s", dir, names[i]);
    printf("case %s\n", names[i]);
    result = run_pdl(path, &scans);
    checks++;
    if (result != 0) {
      printf("case %s FAILED (%d)\n", names[i], result);
      (*failed)++;
    } else {
      printf("case %s: %d scans, %d reads\n", names[i], scans, sc_ijtag_rt_reads());
    }
    (*files)++;
  }
}

/* Wrong expectations and bad input must be refused */
static void test_refusals(void) {
  static const char *const bad[] = {
      "iRead SIB_EXT 1\niApply\n",
      "iRead INST3.TDR 0x001\niApply\n",
      "iWrite INST0.TDR 0x2\niApply\n",
      "iWrite INST3.DATA 0x1\niApply\n",
      "iWrite INST3.TDR 0x1\n",
      "iWrite INST3.TDR 0x1\niWrite SIB_EXT 0\niApply\n",
      "iWrite SIB_INST9 1\niApply\n",
      "iFrobnicate\n",
      "iRead MBIST.REG[0x03] 0x5\niApply\n",
      "iWrite MBIST.REG[0x40] 0x1\niApply\n",
      "iWrite MBIST.TDR 0x1\niApply\n",
      "iWrite MBIST.REG[0x03] 0x100000000\niApply\n",
      "iWrite MBIST.REG[0x03] 0x1\niApply abort tms 3\n",
      "iWrite MBIST.REG[0x03] 0x1\niRead MBIST.REG[0x03]\niWrite SIB_MBIST 0\niApply\n",
  };
  char path[] = "/tmp/sc_ijtag_refusal_XXXXXX";
  printf("refusals\n");
  for (size_t i = 0; i < sizeof(bad) / sizeof(bad[0]); i++) {
    int fd = mkstemp(path);
    FILE *file;
    int scans;
    CHECK(fd >= 0, "mkstemp");
    file = fdopen(fd, "w");
    fputs(bad[i], file);
    fclose(file);
    CHECK(run_pdl(path, &scans) < 0, "refusal %zu was accepted", i);
    printf("  refused as expected: %s\n", sc_ijtag_rt_message());
    remove(path);
    strcpy(path, "/tmp/sc_ijtag_refusal_XXXXXX");
  }

  /* Register accesses need the TDR attached */
  {
    int fd = mkstemp(path);
    FILE *file;
    int scans;
    CHECK(fd >= 0, "mkstemp");
    file = fdopen(fd, "w");
    fputs("iWrite MBIST.REG[0x01] 0x1\niApply\n", file);
    fclose(file);
    sc_ijtag_model_attach(SC_IJTAG_INT_MBIST, 0);
    CHECK(run_pdl(path, &scans) < 0, "access to an unattached TDR was accepted");
    printf("  refused as expected: %s\n", sc_ijtag_rt_message());
    sc_ijtag_model_attach(SC_IJTAG_INT_MBIST, 1);
    remove(path);
  }
}

int main(int argc, char **argv) {
  const char *dir = argc > 1 ? argv[1] : "dv/tests/cases";
  char path[512];
  int files = 0;
  int failed = 0;
  snprintf(path, sizeof(path), "%.400s/instruments.txt", dir);
  CHECK(sc_ijtag_instruments_load(path) == 0, "instrument descriptions");
  test_network();
  test_check_field();
  test_internal();
  sc_ijtag_model_attach(SC_IJTAG_INT_MBIST, 1);
  test_refusals();
  test_cases(dir, &files, &failed);
  {
    int scans = 0;
    printf("random stream, seed %d, %d groups\n", RANDOM_SEED, RANDOM_GROUPS);
    mbist_scans = 0;
    CHECK(run_pdl(NULL, &scans) == 0, "random stream failed");
    printf("random stream: %d scans, %d reads, %d through the open memory BIST TDR\n", scans,
           sc_ijtag_rt_reads(), mbist_scans);
    CHECK(mbist_scans > 0, "the random stream never opened SIB_MBIST");
    CHECK_EQ(sc_ijtag_tap_net()->internal[SC_IJTAG_INT_MBIST].accesses, 0);
  }
  printf("%d checks, %d PDL cases, %d failed\n", checks, files, failed);
  if (failed || files == 0) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
