/* PDL retargeter of the IEEE 1687 network */
#include <ctype.h>
#include <inttypes.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_ijtag_model.h"

#define MAX_COMMANDS 4096
#define MAX_ACCESSES 64
#define MAX_OPS 256
#define MAX_REGISTER_ACCESSES 32
#define MAX_SCANS_PER_APPLY 8
#define MESSAGE_MAX 256
#define ERROR_MAX 1024
#define IR_IDCODE 0x02

enum command_kind {
  CMD_WRITE,
  CMD_READ,
  CMD_APPLY,
  CMD_RESET,
  CMD_RESET_TRST,
  CMD_OTHER_IR,
  CMD_FLIP,
  CMD_NOTE
};

enum abort_kind { ABORT_NONE, ABORT_TRST, ABORT_TMS };

/* A register of the network: a SIB, an instrument TDR, or a register word
   behind the register-access TDR of an internal segment */
struct target {
  int sib;
  int port;
  int segment;
  int word;
};

struct command {
  enum command_kind kind;
  int line;
  struct target target;
  uint64_t value;
  int has_value;
  int abort_kind;
  int abort_bit;
  int abort_wrap;
  int length;
  char text[MESSAGE_MAX];
};

struct access {
  struct target target;
  int write;
  uint64_t write_value;
  int read;
  int read_has_value;
  uint64_t read_value;
  int line;
};

struct op {
  int kind;
  int value;
  int length;
  int abort_bit;
  int line;
  unsigned char tdi[SC_IJTAG_PATH_MAX];
  unsigned char expect[SC_IJTAG_PATH_MAX];
  unsigned char care[SC_IJTAG_PATH_MAX];
  char message[MESSAGE_MAX];
  int check_after;
  struct sc_ijtag_net after;
};

static struct {
  struct command commands[MAX_COMMANDS];
  int command_count;
  int next_command;
  struct access accesses[MAX_ACCESSES];
  int access_count;
  struct op ops[MAX_OPS];
  int op_count;
  int op_next;
  struct op *current;
  int previous_checked;
  struct sc_ijtag_net previous_after;
  struct sc_ijtag_net shadow;
  int ir;
  int diverged;
  int scans;
  int reads;
  char error[ERROR_MAX];
  char path[512];
} rt;

static int fail(int line, const char *format, ...) {
  char text[MESSAGE_MAX];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  snprintf(rt.error, sizeof(rt.error), "%s:%d: %s", rt.path, line, text);
  return -1;
}

static int parse_value(const char *text, uint64_t *value) {
  char *end;
  if (strncmp(text, "0b", 2) == 0) {
    *value = 0;
    if (!text[2]) {
      return -1;
    }
    for (const char *c = text + 2; *c; c++) {
      if (*c != '0' && *c != '1') {
        return -1;
      }
      *value = (*value << 1) | (uint64_t)(*c - '0');
    }
    return 0;
  }
  *value = strtoull(text, &end, 0);
  return (*end || end == text) ? -1 : 0;
}

/* Resolve REG[<word>] of an internal segment */
static int parse_register(int segment, const char *text, struct target *target, int line) {
  char word_text[SC_IJTAG_NAME_MAX];
  size_t length = strlen(text);
  uint64_t word;
  if (strncmp(text, "REG[", 4) != 0 || length < 6 || text[length - 1] != ']' ||
      length - 5 >= sizeof(word_text)) {
    return fail(line, "%s has registers REG[<word>], not %s", sc_ijtag_int_tdr[segment].name, text);
  }
  memcpy(word_text, text + 4, length - 5);
  word_text[length - 5] = '\0';
  if (parse_value(word_text, &word) || word >> sc_ijtag_int_tdr[segment].word_width) {
    return fail(line, "bad register word %s", word_text);
  }
  if (!sc_ijtag_model_attached(segment)) {
    return fail(line, "%s is not attached to the network", sc_ijtag_int_tdr[segment].name);
  }
  target->segment = segment;
  target->word = (int)word;
  return 0;
}

/* Resolve <instance>.<register> or a SIB name */
static int parse_target(const char *text, struct target *target, int line) {
  char instance[SC_IJTAG_NAME_MAX];
  const char *dot = strchr(text, '.');
  target->sib = -1;
  target->port = -1;
  target->segment = -1;
  target->word = 0;
  if (!dot) {
    target->sib = sc_ijtag_find_sib(text);
    return target->sib < 0 ? fail(line, "unknown SIB %s", text) : 0;
  }
  if ((size_t)(dot - text) >= sizeof(instance)) {
    return fail(line, "name too long: %s", text);
  }
  memcpy(instance, text, (size_t)(dot - text));
  instance[dot - text] = '\0';
  for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
    if (strcmp(sc_ijtag_int_tdr[segment].name, instance) == 0) {
      return parse_register(segment, dot + 1, target, line);
    }
  }
  target->port = sc_ijtag_find_instrument(instance);
  if (target->port < 0) {
    return fail(line, "unknown instance %s", instance);
  }
  if (strcmp(sc_ijtag_instrument(target->port)->reg, dot + 1) != 0) {
    return fail(line, "instance %s has no register %s", instance, dot + 1);
  }
  return 0;
}

static uint64_t target_mask(const struct target *target) {
  if (target->segment >= 0) {
    int width = sc_ijtag_int_tdr[target->segment].data_width;
    return width >= 64 ? ~0ull : (1ull << width) - 1;
  }
  return target->port >= 0 ? sc_ijtag_tdr_mask(target->port) : 1u;
}

static int host_of(const int *table, int value) {
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (table[i] == value) {
      return i;
    }
  }
  return -1;
}

static int parse_line(char *line, int line_number) {
  char *words[8];
  int count = 0;
  struct command *command;
  char *note = NULL;
  char *hash;

  /* Take the text of iNote before splitting */
  while (isspace((unsigned char)*line)) {
    line++;
  }
  if (strncmp(line, "iNote", 5) == 0 && isspace((unsigned char)line[5])) {
    note = line + 6;
    note[strcspn(note, "\r\n")] = '\0';
  } else {
    hash = strchr(line, '#');
    if (hash) {
      *hash = '\0';
    }
    for (char *word = strtok(line, " \t\r\n;"); word && count < 8; word = strtok(NULL, " \t\r\n;")) {
      words[count++] = word;
    }
    if (count == 0) {
      return 0;
    }
  }
  if (rt.command_count >= MAX_COMMANDS) {
    return fail(line_number, "too many commands");
  }
  command = &rt.commands[rt.command_count++];
  memset(command, 0, sizeof(*command));
  command->line = line_number;
  if (note) {
    command->kind = CMD_NOTE;
    while (isspace((unsigned char)*note)) {
      note++;
    }
    if (*note == '"') {
      note++;
      note[strcspn(note, "\"")] = '\0';
    }
    snprintf(command->text, sizeof(command->text), "%s", note);
    return 0;
  }

  if (strcmp(words[0], "iWrite") == 0 || strcmp(words[0], "iRead") == 0) {
    int write = words[0][1] == 'W';
    command->kind = write ? CMD_WRITE : CMD_READ;
    if (count < 2 || count > 3 || (write && count != 3)) {
      return fail(line_number, "usage: %s <instance>.<register>|<SIB> %s", words[0],
                  write ? "<value>" : "[<expected>]");
    }
    if (parse_target(words[1], &command->target, line_number)) {
      return -1;
    }
    if (count == 3) {
      if (parse_value(words[2], &command->value)) {
        return fail(line_number, "bad value %s", words[2]);
      }
      if (command->value & ~target_mask(&command->target)) {
        return fail(line_number, "value %s is wider than %s", words[2], words[1]);
      }
      command->has_value = 1;
    }
    return 0;
  }
  if (strcmp(words[0], "iApply") == 0) {
    command->kind = CMD_APPLY;
    if (count == 1) {
      return 0;
    }
    if (count == 4 && strcmp(words[1], "abort") == 0) {
      command->abort_kind = strcmp(words[2], "trst") == 0  ? ABORT_TRST
                            : strcmp(words[2], "tms") == 0 ? ABORT_TMS
                                                           : ABORT_NONE;
      command->abort_bit = atoi(words[3]);
      if (command->abort_kind != ABORT_NONE && command->abort_bit >= 0) {
        return 0;
      }
    }
    return fail(line_number, "usage: iApply [abort trst|tms <bit>]");
  }
  if (strcmp(words[0], "iReset") == 0) {
    if (count == 1) {
      command->kind = CMD_RESET;
      return 0;
    }
    if (count == 2 && strcmp(words[1], "trst") == 0) {
      command->kind = CMD_RESET_TRST;
      return 0;
    }
    return fail(line_number, "usage: iReset [trst]");
  }
  if (strcmp(words[0], "iOtherIR") == 0) {
    uint64_t code;
    command->kind = CMD_OTHER_IR;
    if (count != 3 || parse_value(words[1], &code) || code > 0xff || code == SC_IJTAG_IR) {
      return fail(line_number, "usage: iOtherIR <instruction other than IJTAG> <length>");
    }
    command->value = code;
    command->length = atoi(words[2]);
    if (command->length < 1 || command->length > SC_IJTAG_PATH_MAX) {
      return fail(line_number, "bad length %s", words[2]);
    }
    return 0;
  }
  if (strcmp(words[0], "iFlipUpdate") == 0) {
    command->kind = CMD_FLIP;
    if (count != 2 || parse_target(words[1], &command->target, line_number) ||
        command->target.sib < 0) {
      return fail(line_number, "usage: iFlipUpdate <SIB>");
    }
    return 0;
  }
  return fail(line_number, "unknown command %s", words[0]);
}

static struct op *new_op(int kind, int line) {
  struct op *op;
  if (rt.op_count >= MAX_OPS) {
    fail(line, "too many scans for one command");
    return NULL;
  }
  op = &rt.ops[rt.op_count++];
  memset(op, 0, sizeof(*op));
  op->kind = kind;
  op->line = line;
  return op;
}

/* Record the state the TAP model must hold once the operation has run */
static void close_op(struct op *op) {
  op->after = rt.shadow;
  op->check_after = !rt.diverged;
}

static int ensure_ijtag(int line) {
  struct op *op;
  if (rt.ir == SC_IJTAG_IR) {
    return 0;
  }
  op = new_op(SC_IJTAG_OP_IR, line);
  if (!op) {
    return -1;
  }
  op->value = SC_IJTAG_IR;
  op->length = 8;
  rt.ir = SC_IJTAG_IR;
  close_op(op);
  return 0;
}

/* Whether a SIB must be open for a target to be on the path */
static int needed_open(int sib, const struct target *target) {
  int node = target->segment >= 0 ? host_of(sc_ijtag_int, target->segment)
             : target->port >= 0  ? host_of(sc_ijtag_port, target->port)
                                  : sc_ijtag_parent[target->sib];
  for (; node >= 0; node = sc_ijtag_parent[node]) {
    if (node == sib) {
      return 1;
    }
  }
  return 0;
}

static int target_on_path(const struct target *target) {
  if (target->segment >= 0) {
    return sc_ijtag_net_int_selected(&rt.shadow, target->segment);
  }
  if (target->port >= 0) {
    return sc_ijtag_net_port_selected(&rt.shadow, target->port);
  }
  return sc_ijtag_net_on_path(&rt.shadow, target->sib);
}

static const char *target_name(const struct target *target) {
  static char name[2 * SC_IJTAG_NAME_MAX + 2];
  if (target->segment >= 0) {
    snprintf(name, sizeof(name), "%s.REG[0x%02x]", sc_ijtag_int_tdr[target->segment].name,
             target->word);
  } else if (target->port >= 0) {
    snprintf(name, sizeof(name), "%s.%s", sc_ijtag_instrument(target->port)->name,
             sc_ijtag_instrument(target->port)->reg);
  } else {
    snprintf(name, sizeof(name), "%s", sc_ijtag_name[target->sib]);
  }
  return name;
}

/* Word a register-access TDR holds after a scan: the last word with the
   accepted tag and its check field, or the next access with the tag flipped */
static uint64_t internal_content(int segment, int carry) {
  const struct sc_ijtag_int_state *state = &rt.shadow.internal[segment];
  int tag_bit = sc_ijtag_int_tdr[segment].tag;
  if (carry >= 0 && rt.accesses[carry].target.segment == segment) {
    const struct access *access = &rt.accesses[carry];
    return sc_ijtag_int_word(segment, !state->tag, access->write, access->target.word,
                             (uint32_t)access->write_value);
  }
  return sc_ijtag_int_seal(segment,
                           (state->last & ~(1ull << tag_bit)) | ((uint64_t)state->tag << tag_bit));
}

/* Plan one DR scan of an iApply group. The first scan with every target on
   the path checks the reads of SIBs and instruments; carry names the register
   access it issues and capture_of the register read whose data it captures.
   Returns 1 when the group may end with this scan. */
static int plan_scan(const struct command *apply, int first, int carry, int capture_of) {
  struct sc_ijtag_cell cells[SC_IJTAG_PATH_MAX];
  unsigned char content[SC_IJTAG_PATH_MAX];
  uint64_t captured[SC_IJTAG_PORT_COUNT] = {0};
  uint64_t captured_internal[SC_IJTAG_INT_COUNT] = {0};
  int captured_sib[SC_IJTAG_SIB_COUNT] = {0};
  unsigned accesses_before[SC_IJTAG_INT_COUNT];
  int length = sc_ijtag_net_path(&rt.shadow, cells, SC_IJTAG_PATH_MAX);
  int final = 1;
  struct op *op;

  if (length < 0) {
    return fail(apply->line, "active path longer than %d bits", SC_IJTAG_PATH_MAX);
  }
  for (int a = 0; a < rt.access_count; a++) {
    if (!target_on_path(&rt.accesses[a].target)) {
      final = 0;
    }
  }
  if (!final) {
    carry = -1;
  }

  /* Choose the content of every cell after the scan */
  for (int c = 0; c < length; c++) {
    if (cells[c].sib >= 0) {
      int sib = cells[c].sib;
      int value = rt.shadow.update[sib];
      for (int a = 0; a < rt.access_count; a++) {
        const struct access *access = &rt.accesses[a];
        if (needed_open(sib, &access->target)) {
          value = 1;
        }
      }
      for (int a = 0; a < rt.access_count; a++) {
        const struct access *access = &rt.accesses[a];
        if (access->write && access->target.sib == sib) {
          value = (int)access->write_value;
        }
      }
      content[c] = (unsigned char)value;
    } else if (cells[c].segment >= 0) {
      content[c] = (unsigned char)((internal_content(cells[c].segment, carry) >> cells[c].bit) & 1u);
    } else {
      int port = cells[c].port;
      uint64_t value = rt.shadow.tdr_update[port];
      for (int a = 0; a < rt.access_count; a++) {
        const struct access *access = &rt.accesses[a];
        if (access->write && access->target.port == port) {
          value = access->write_value;
        }
      }
      content[c] = (unsigned char)((value >> cells[c].bit) & 1u);
    }
  }

  /* Only the last scan of a group is aborted */
  if (ensure_ijtag(apply->line)) {
    return -1;
  }
  op = new_op(apply->abort_kind != ABORT_NONE && final
                  ? (apply->abort_kind == ABORT_TRST ? SC_IJTAG_OP_DR_TRST : SC_IJTAG_OP_DR_TMS_RESET)
                  : SC_IJTAG_OP_DR,
              apply->line);
  if (!op) {
    return -1;
  }
  op->length = length;
  op->abort_bit = apply->abort_wrap ? apply->abort_bit % length : apply->abort_bit;
  if (op->kind != SC_IJTAG_OP_DR && op->abort_bit >= length) {
    return fail(apply->line, "abort bit %d is past the %d-bit path", apply->abort_bit, length);
  }

  /* Capture, then shift; bit c of the scan leaves and lands at position c */
  sc_ijtag_net_capture(&rt.shadow);
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    captured[port] = rt.shadow.tdr_shift[port];
  }
  for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
    captured_internal[segment] = rt.shadow.internal[segment].shift;
    accesses_before[segment] = rt.shadow.internal[segment].accesses;
  }
  for (int sib = 0; sib < SC_IJTAG_SIB_COUNT; sib++) {
    captured_sib[sib] = rt.shadow.shift[sib];
  }
  for (int c = 0; c < length; c++) {
    op->expect[c] = (unsigned char)sc_ijtag_net_tdo(&rt.shadow);
    op->care[c] = cells[c].sib >= 0;
    op->tdi[c] = content[c];
    if (op->kind == SC_IJTAG_OP_DR || c < op->abort_bit) {
      sc_ijtag_net_shift(&rt.shadow, op->tdi[c]);
    }
  }
  for (int a = 0; a < rt.access_count; a++) {
    const struct access *access = &rt.accesses[a];
    uint64_t predicted;
    if (!access->read || access->target.segment >= 0 || !final || !first) {
      continue;
    }
    if (access->target.port >= 0) {
      predicted = captured[access->target.port];
      for (int c = 0; c < length; c++) {
        if (cells[c].port == access->target.port) {
          op->care[c] = 1;
        }
      }
    } else {
      predicted = (uint64_t)captured_sib[access->target.sib];
    }
    if (access->read_has_value && access->read_value != predicted) {
      return fail(access->line, "iRead %s expects 0x%" PRIx64 ", the model predicts 0x%" PRIx64,
                  target_name(&access->target), access->read_value, predicted);
    }
    rt.reads++;
  }

  /* The data of a register read come back in the capture of a later scan */
  if (capture_of >= 0) {
    const struct access *access = &rt.accesses[capture_of];
    int segment = access->target.segment;
    const struct sc_ijtag_int_format *tdr = &sc_ijtag_int_tdr[segment];
    uint64_t predicted = (captured_internal[segment] >> tdr->data_lsb) & target_mask(&access->target);
    for (int c = 0; c < length; c++) {
      int bit = cells[c].bit;
      if (cells[c].segment == segment &&
          ((bit >= tdr->data_lsb && bit < tdr->data_lsb + tdr->data_width) || bit == tdr->done ||
           bit == tdr->refused)) {
        op->care[c] = 1;
      }
    }
    if (access->read_has_value && access->read_value != predicted) {
      return fail(access->line, "iRead %s expects 0x%" PRIx64 ", the model predicts 0x%" PRIx64,
                  target_name(&access->target), access->read_value, predicted);
    }
    rt.reads++;
  }
  if (op->kind == SC_IJTAG_OP_DR) {
    sc_ijtag_net_update(&rt.shadow);
  } else {
    /* Five TMS high leave Shift-DR with TDI low and pass Update-DR. A
       register-access TDR whose tag cell has flipped takes that word as an
       access only after a full word of shifts and with a matching check
       field, and otherwise rejects it. Either reset then leaves every SIB
       closed and every TDR at reset. */
    if (op->kind == SC_IJTAG_OP_DR_TMS_RESET) {
      sc_ijtag_net_shift(&rt.shadow, 0);
      sc_ijtag_net_update(&rt.shadow);
    }
    sc_ijtag_net_reset(&rt.shadow);
    rt.ir = IR_IDCODE;
  }
  rt.scans++;
  snprintf(op->message, sizeof(op->message), "%d-bit scan%s%s", length, final ? "" : " (opening)",
           carry >= 0 ? ", register access" : "");
  close_op(op);

  /* Confirm that the writes took effect and that each scan issued the access it carried */
  if (final && op->kind == SC_IJTAG_OP_DR) {
    for (int a = 0; a < rt.access_count; a++) {
      const struct access *access = &rt.accesses[a];
      uint64_t now;
      if (!access->write || access->target.segment >= 0) {
        continue;
      }
      now = access->target.port >= 0 ? rt.shadow.tdr_update[access->target.port]
                                     : (uint64_t)rt.shadow.update[access->target.sib];
      if (now != access->write_value) {
        return fail(apply->line, "%s holds 0x%" PRIx64 " after the write of 0x%" PRIx64,
                    target_name(&access->target), now, access->write_value);
      }
    }
    for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
      int issued = carry >= 0 && rt.accesses[carry].target.segment == segment;
      if (rt.shadow.internal[segment].accesses != accesses_before[segment] + (unsigned)issued) {
        return fail(apply->line, "%s took %u accesses in a scan that carried %d",
                    sc_ijtag_int_tdr[segment].name,
                    rt.shadow.internal[segment].accesses - accesses_before[segment], issued);
      }
    }
  }
  return final || op->kind != SC_IJTAG_OP_DR;
}

/* Wait in Run-Test/Idle for a register access to complete */
static int plan_idle(const struct command *apply, int segment) {
  struct op *op = new_op(SC_IJTAG_OP_IDLE, apply->line);
  if (!op) {
    return -1;
  }
  op->length = sc_ijtag_int_tdr[segment].settle;
  close_op(op);
  return 0;
}

static int plan_apply(const struct command *apply) {
  int internal[MAX_REGISTER_ACCESSES];
  int internal_count = 0;
  int done = 0;
  struct op *check;

  /* Register accesses go one per scan in the order written */
  for (int a = 0; a < rt.access_count; a++) {
    if (rt.accesses[a].target.segment < 0) {
      continue;
    }
    if (internal_count >= MAX_REGISTER_ACCESSES) {
      return fail(apply->line, "more than %d register accesses in one group",
                  MAX_REGISTER_ACCESSES);
    }
    internal[internal_count++] = a;
  }
  if (internal_count > 0 && apply->abort_kind != ABORT_NONE) {
    return fail(apply->line, "a group with register accesses cannot be aborted");
  }

  /* A group may close a SIB above one of its targets only in its single scan */
  for (int a = 0; a < rt.access_count; a++) {
    const struct access *access = &rt.accesses[a];
    if (!access->write || access->target.sib < 0 || access->write_value) {
      continue;
    }
    for (int b = 0; b < rt.access_count; b++) {
      const struct access *other = &rt.accesses[b];
      int scans_after = other->target.segment >= 0 && (internal_count > 1 || other->read);
      if (needed_open(access->target.sib, &other->target) &&
          (!target_on_path(&other->target) || scans_after)) {
        return fail(access->line, "%s is closed before %s is reached",
                    sc_ijtag_name[access->target.sib], target_name(&other->target));
      }
    }
  }

  /* Open the path, then issue the first register access with the other targets */
  for (int scan = 0; scan < MAX_SCANS_PER_APPLY && !done; scan++) {
    done = plan_scan(apply, 1, internal_count > 0 ? internal[0] : -1, -1);
    if (done < 0) {
      return -1;
    }
  }
  if (!done) {
    return fail(apply->line, "targets not reached in %d scans", MAX_SCANS_PER_APPLY);
  }
  if (apply->abort_kind != ABORT_NONE) {
    rt.access_count = 0;
    return 0;
  }

  /* Issue the other register accesses, each scan capturing the read before it */
  for (int i = 0; i < internal_count; i++) {
    const struct access *access = &rt.accesses[internal[i]];
    int next = i + 1 < internal_count ? internal[i + 1] : -1;
    if (plan_idle(apply, access->target.segment)) {
      return -1;
    }
    if (next < 0 && !access->read) {
      break;
    }
    if (plan_scan(apply, 0, next, access->read ? internal[i] : -1) < 0) {
      return -1;
    }
  }
  rt.access_count = 0;
  check = new_op(SC_IJTAG_OP_CHECK, apply->line);
  if (!check) {
    return -1;
  }
  close_op(check);
  return 0;
}

static int add_access(const struct command *command) {
  struct access *access = NULL;
  for (int a = 0; a < rt.access_count && command->target.segment < 0; a++) {
    struct target *target = &rt.accesses[a].target;
    if (target->sib == command->target.sib && target->port == command->target.port &&
        target->segment < 0) {
      access = &rt.accesses[a];
    }
  }
  if (!access) {
    if (rt.access_count >= MAX_ACCESSES) {
      return fail(command->line, "too many accesses before iApply");
    }
    access = &rt.accesses[rt.access_count++];
    memset(access, 0, sizeof(*access));
    access->target = command->target;
  }
  access->line = command->line;
  if (command->kind == CMD_WRITE) {
    access->write = 1;
    access->write_value = command->value;
  } else {
    access->read = 1;
    access->read_has_value = command->has_value;
    access->read_value = command->value;
  }
  return 0;
}

/* Turn the next command into operations */
static int expand_command(void) {
  const struct command *command = &rt.commands[rt.next_command++];
  struct op *op;
  if (command->kind != CMD_WRITE && command->kind != CMD_READ && command->kind != CMD_APPLY &&
      rt.access_count > 0) {
    return fail(command->line, "accesses pending without iApply");
  }
  switch (command->kind) {
    case CMD_WRITE:
    case CMD_READ:
      return add_access(command);
    case CMD_APPLY:
      return plan_apply(command);
    case CMD_RESET:
    case CMD_RESET_TRST:
      op = new_op(command->kind == CMD_RESET ? SC_IJTAG_OP_TMS_RESET : SC_IJTAG_OP_TRST,
                  command->line);
      if (!op) {
        return -1;
      }
      sc_ijtag_net_reset(&rt.shadow);
      rt.ir = IR_IDCODE;
      close_op(op);
      return 0;
    case CMD_OTHER_IR:
      op = new_op(SC_IJTAG_OP_IR, command->line);
      if (!op) {
        return -1;
      }
      op->value = (int)command->value;
      op->length = 8;
      rt.ir = op->value;
      close_op(op);
      op = new_op(SC_IJTAG_OP_OTHER_DR, command->line);
      if (!op) {
        return -1;
      }
      op->length = command->length;
      close_op(op);
      return 0;
    case CMD_FLIP:
      op = new_op(SC_IJTAG_OP_FLIP_UPDATE, command->line);
      if (!op) {
        return -1;
      }
      op->value = command->target.sib;
      rt.diverged = 1;
      close_op(op);
      return 0;
    case CMD_NOTE:
      op = new_op(SC_IJTAG_OP_MESSAGE, command->line);
      if (!op) {
        return -1;
      }
      snprintf(op->message, sizeof(op->message), "%s", command->text);
      close_op(op);
      return 0;
  }
  return 0;
}

int sc_ijtag_rt_open(const char *pdl_path) {
  FILE *file;
  char line[512];
  int line_number = 0;
  memset(&rt, 0, sizeof(rt));
  snprintf(rt.path, sizeof(rt.path), "%s", pdl_path);
  rt.ir = IR_IDCODE;
  sc_ijtag_net_reset(&rt.shadow);
  if (!sc_ijtag_instruments_loaded()) {
    fail(0, "no instrument descriptions loaded");
    return -1;
  }
  file = fopen(pdl_path, "r");
  if (!file) {
    fail(0, "cannot open");
    return -1;
  }
  while (fgets(line, sizeof(line), file)) {
    line_number++;
    if (parse_line(line, line_number)) {
      fclose(file);
      return -1;
    }
  }
  fclose(file);
  return 0;
}

/* Random command stream from a fixed seed */
static uint32_t random_state;

static uint32_t next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static uint64_t random_wide(void) { return ((uint64_t)next_random() << 32) | next_random(); }

static struct command *random_command(enum command_kind kind) {
  struct command *command;
  if (rt.command_count >= MAX_COMMANDS) {
    return NULL;
  }
  command = &rt.commands[rt.command_count++];
  memset(command, 0, sizeof(*command));
  command->kind = kind;
  command->line = rt.command_count;
  return command;
}

/* One random access group, never closing a SIB above another target of it */
static int random_group(void) {
  struct command *group[4];
  int count = 1 + (int)(next_random() % 4);
  struct command *apply;
  for (int i = 0; i < count; i++) {
    uint32_t draw = next_random();
    int write = draw % 3 != 0;
    struct command *command = random_command(write ? CMD_WRITE : CMD_READ);
    if (!command) {
      return -1;
    }
    command->target.segment = -1;
    if ((draw >> 4) % 5 < 3) {
      command->target.sib = -1;
      command->target.port = (int)((draw >> 8) % SC_IJTAG_PORT_COUNT);
      command->value = random_wide() & sc_ijtag_tdr_mask(command->target.port);
    } else {
      command->target.sib = (int)((draw >> 8) % SC_IJTAG_SIB_COUNT);
      command->target.port = -1;
      command->value = (draw >> 16) & 1u;

      /* An open SIB over a tied-off segment closes at every scan, so only close it */
      if (sc_ijtag_int[command->target.sib] >= 0 &&
          !sc_ijtag_model_attached(sc_ijtag_int[command->target.sib])) {
        command->value = 0;
      }
    }
    command->has_value = write;
    group[i] = command;
  }
  for (int i = 0; i < count; i++) {
    if (group[i]->kind != CMD_WRITE || group[i]->target.sib < 0 || group[i]->value) {
      continue;
    }
    for (int j = 0; j < count; j++) {
      if (needed_open(group[i]->target.sib, &group[j]->target)) {
        group[i]->kind = CMD_READ;
        group[i]->has_value = 0;
      }
    }
  }
  apply = random_command(CMD_APPLY);
  if (!apply) {
    return -1;
  }
  if (next_random() % 40 == 0) {
    apply->abort_kind = next_random() % 2 ? ABORT_TRST : ABORT_TMS;
    apply->abort_bit = (int)(next_random() % 64);
    apply->abort_wrap = 1;
  }
  return 0;
}

int sc_ijtag_rt_open_random(int seed, int groups) {
  static const int other_codes[] = {0x02, 0xff, 0x15, 0x3c};
  memset(&rt, 0, sizeof(rt));
  snprintf(rt.path, sizeof(rt.path), "random stream, seed %d", seed);
  rt.ir = IR_IDCODE;
  sc_ijtag_net_reset(&rt.shadow);
  random_state = (uint32_t)seed ? (uint32_t)seed : 1u;
  if (!sc_ijtag_instruments_loaded()) {
    fail(0, "no instrument descriptions loaded");
    return -1;
  }
  for (int g = 0; g < groups; g++) {
    uint32_t draw = next_random() % 100;
    struct command *command;
    if (g % 50 == 0) {
      command = random_command(CMD_NOTE);
      if (!command) {
        return fail(0, "too many commands");
      }
      snprintf(command->text, sizeof(command->text), "random group %d of %d", g, groups);
    }
    if (draw < 2) {
      command = random_command(draw ? CMD_RESET_TRST : CMD_RESET);
    } else if (draw < 6) {
      command = random_command(CMD_OTHER_IR);
      if (command) {
        command->value = (uint64_t)other_codes[next_random() % 4];
        command->length = 1 + (int)(next_random() % 40);
      }
    } else {
      if (random_group()) {
        return fail(0, "too many commands");
      }
      continue;
    }
    if (!command) {
      return fail(0, "too many commands");
    }
  }
  return 0;
}

/* Hand out the next operation once the previous one has run on the TAP model */
int sc_ijtag_rt_next(void) {
  if (rt.error[0]) {
    return SC_IJTAG_OP_ERROR;
  }
  if (rt.previous_checked && !sc_ijtag_net_equal(&rt.previous_after, sc_ijtag_tap_net())) {
    fail(rt.current ? rt.current->line : 0, "retargeter and TAP model disagree on the network state");
    return SC_IJTAG_OP_ERROR;
  }
  while (rt.op_next >= rt.op_count) {
    rt.op_count = 0;
    rt.op_next = 0;
    if (rt.next_command >= rt.command_count) {
      if (rt.access_count > 0) {
        fail(rt.commands[rt.command_count - 1].line, "accesses pending without iApply");
        return SC_IJTAG_OP_ERROR;
      }
      rt.current = NULL;
      rt.previous_checked = 0;
      return SC_IJTAG_OP_END;
    }
    if (expand_command()) {
      return SC_IJTAG_OP_ERROR;
    }
  }
  rt.current = &rt.ops[rt.op_next++];
  rt.previous_checked = rt.current->check_after;
  rt.previous_after = rt.current->after;
  return rt.current->kind;
}

int sc_ijtag_rt_value(void) { return rt.current ? rt.current->value : 0; }
int sc_ijtag_rt_length(void) { return rt.current ? rt.current->length : 0; }
int sc_ijtag_rt_abort_bit(void) { return rt.current ? rt.current->abort_bit : 0; }

int sc_ijtag_rt_tdi(int bit) {
  return rt.current && bit >= 0 && bit < SC_IJTAG_PATH_MAX ? rt.current->tdi[bit] : 0;
}

int sc_ijtag_rt_expect(int bit) {
  return rt.current && bit >= 0 && bit < SC_IJTAG_PATH_MAX ? rt.current->expect[bit] : 0;
}

int sc_ijtag_rt_care(int bit) {
  return rt.current && bit >= 0 && bit < SC_IJTAG_PATH_MAX ? rt.current->care[bit] : 0;
}

const char *sc_ijtag_rt_message(void) {
  if (rt.error[0]) {
    return rt.error;
  }
  return rt.current ? rt.current->message : "";
}

int sc_ijtag_rt_line(void) { return rt.current ? rt.current->line : 0; }
int sc_ijtag_rt_scans(void) { return rt.scans; }
int sc_ijtag_rt_reads(void) { return rt.reads; }
