/* ------------------------------------------------------------------------- */
/* mi_model_test.c : standalone self-test of the reference model             */
/* ------------------------------------------------------------------------- */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mi_driver.h"
#include "mi_model.h"
#include "mi_model_int.h"
#include "mi_model_rpt.h"

static int            failures;
static int            checks;
static mi_frame_in_t  frame_in;
static mi_frame_out_t frame_out;
static mi_drv_bus_t   bus;

#define SHIM_PORT 5000

/* ========================================================================= */
/* Checking                                                                  */
/* ========================================================================= */

static void check(const char *what, uint64_t got, uint64_t expected)
{
  checks++;
  if (got != expected) {
    failures++;
    printf("ERROR %s: got 0x%llx, expected 0x%llx\n", what, (unsigned long long)got,
           (unsigned long long)expected);
  }
}

static int hex_bytes(const char *hex, uint8_t *bytes)
{
  int len = 0;

  while (hex[0] != '\0' && hex[1] != '\0') {
    unsigned value;

    if (sscanf(hex, "%2x", &value) != 1) {
      printf("ERROR bad hex literal\n");
      failures++;
      return len;
    }
    bytes[len++] = (uint8_t)value;
    hex += 2;
  }
  return len;
}

static void check_bytes(const char *what, const uint8_t *got, int got_len, const char *hex)
{
  static uint8_t expected[MI_MAX_BYTES];
  int            len = hex_bytes(hex, expected);
  int            i;

  check(what, (uint64_t)got_len, (uint64_t)len);
  for (i = 0; i < len && i < got_len; i++) {
    if (got[i] != expected[i]) {
      printf("ERROR %s: byte %d got 0x%02x, expected 0x%02x\n", what, i, got[i], expected[i]);
      failures++;
      return;
    }
  }
  checks++;
}

static uint32_t reg(uint32_t addr)
{
  uint32_t data = 0;

  if (mi_model_reg_read(addr, &data) != 0) {
    printf("ERROR read of 0x%04x refused\n", addr);
    failures++;
  }
  return data;
}

static void set(uint32_t addr, uint32_t data)
{
  if (mi_model_reg_write(addr, data, 0xFu) != 0) {
    printf("ERROR write of 0x%04x refused\n", addr);
    failures++;
  }
}

/* ========================================================================= */
/* Frames                                                                    */
/* ========================================================================= */

static void frame_start(void)
{
  memset(&frame_in, 0, sizeof(frame_in));
  frame_in.sb.ig_port   = 0x0102;
  frame_in.sb.eg_port   = 0x0005;
  frame_in.sb.qid       = 7;
  frame_in.sb.enq_depth = 0x12345;
  frame_in.sb.deq_depth = 0x1ABCD;
  frame_in.sb.ig_ts     = 0x123456789ABCull;
  frame_in.egress_time  = 0x123456790000ull;
}

/* Well-formed beats of the given bytes */
static void frame_bytes(const uint8_t *bytes, int len)
{
  int i;

  memcpy(frame_in.data, bytes, (size_t)len);
  frame_in.nbeats = (len + 127) / 128;
  for (i = 0; i < len; i++) {
    frame_in.keep[i / 8] |= (uint8_t)(1u << (i % 8));
  }
}

static void frame_hex(const char *hex)
{
  static uint8_t bytes[MI_MAX_BYTES];

  frame_bytes(bytes, hex_bytes(hex, bytes));
}

static void default_program(void)
{
  mi_model_reset();
  mi_drv_default_parse(&bus, 1, SHIM_PORT, 0x2E, 0x3F);
  mi_drv_bank_switch(&bus);
}

/* IPv4 and UDP to port 5000 with a shim, a 12-word bitmap and rhc 5 */
static const char *frame_bitmap12 =
    "02000000000102000000000208004500003200010000401166b80a0000010a000002"
    "04d21388001e5dda1003123410000c05ffc00042a0a1a2a3a4a5a6a7a8a9";

/* ========================================================================= */
/* Sink mode                                                                 */
/* ========================================================================= */

#define SINK_PORT_BIT (1u << 5)
#define SHIM_DSCP     0x2E
#define PLAIN_DSCP    0x0A

typedef struct {
  int ip6;
  int tcp;
  int vlans;
  int ext_bytes;
  int payload;
  int udp_zero;
} plain_t;

/* Where the headers of a plain frame sit */
typedef struct {
  int ip_off;
  int l4_off;
} plain_offsets_t;

static uint32_t sum16(const uint8_t *bytes, int len)
{
  uint32_t sum = 0;
  int      i;

  for (i = 0; i + 1 < len; i += 2) {
    sum += ((uint32_t)bytes[i] << 8) | bytes[i + 1];
  }
  if (len & 1) {
    sum += (uint32_t)bytes[len - 1] << 8;
  }
  return sum;
}

/* Ones' complement sum of the pseudo-header and the L4 bytes */
static uint32_t l4_sum(const uint8_t *b, const plain_t *f, const plain_offsets_t *o, int l4_len)
{
  uint32_t sum = f->tcp ? 6u : 17u;

  sum += (uint32_t)l4_len;
  if (f->ip6) {
    sum += sum16(&b[o->ip_off + 8], 32);
  } else {
    sum += sum16(&b[o->ip_off + 12], 8);
  }
  return mi_cksum_fold((uint64_t)sum + sum16(&b[o->l4_off], l4_len));
}

static int l4_length(const uint8_t *b, const plain_t *f, const plain_offsets_t *o)
{
  if (!f->tcp) {
    return mi_be16(&b[o->l4_off + 4]);
  }
  if (f->ip6) {
    return mi_be16(&b[o->ip_off + 4]) - (o->l4_off - o->ip_off - 40);
  }
  return mi_be16(&b[o->ip_off + 2]) - 4 * (b[o->ip_off] & 0xF);
}

/* Every length and checksum of the frame agrees with its bytes */
static void check_sums(const char *name, const uint8_t *b, int len, const plain_t *f,
                       const plain_offsets_t *o)
{
  char what[96];
  int  l4_len = l4_length(b, f, o);

  snprintf(what, sizeof(what), "%s IP length", name);
  if (f->ip6) {
    check(what, (uint64_t)(o->ip_off + 40 + mi_be16(&b[o->ip_off + 4])), (uint64_t)len);
  } else {
    check(what, (uint64_t)(o->ip_off + mi_be16(&b[o->ip_off + 2])), (uint64_t)len);
    snprintf(what, sizeof(what), "%s IPv4 checksum", name);
    check(what, mi_cksum_bytes(&b[o->ip_off], 20), 0);
  }
  snprintf(what, sizeof(what), "%s L4 length", name);
  check(what, (uint64_t)(o->l4_off + l4_len), (uint64_t)len);
  snprintf(what, sizeof(what), "%s L4 checksum", name);
  if (!f->tcp && f->udp_zero) {
    check(what, mi_be16(&b[o->l4_off + 6]), 0);
  } else {
    check(what, l4_sum(b, f, o, l4_len), 0xFFFF);
  }
}

/* Ethernet, VLAN tags, IPv4 or IPv6 with one extension header, UDP or TCP
 * and a payload, with correct lengths and checksums */
static int plain_frame(const plain_t *f, uint8_t *b, plain_offsets_t *o)
{
  static const uint8_t macs[12] = {2, 0, 0, 0, 0, 1, 2, 0, 0, 0, 0, 2};
  int                  l4_len   = (f->tcp ? 20 : 8) + f->payload;
  int                  proto    = f->tcp ? 6 : 17;
  int                  off      = 12;
  int                  len;
  int                  i;

  memcpy(b, macs, 12);
  for (i = 0; i < f->vlans; i++) {
    mi_put_be32(&b[off], 0x81000064u + (uint32_t)i);
    off += 4;
  }
  mi_put_be16(&b[off], f->ip6 ? 0x86DD : 0x0800);
  off += 2;
  o->ip_off = off;
  if (f->ip6) {
    mi_put_be32(&b[off], 0x60000000u | ((PLAIN_DSCP << 2 | 1u) << 20) | 0x12345u);
    mi_put_be16(&b[off + 4], (uint16_t)(f->ext_bytes + l4_len));
    b[off + 6] = (uint8_t)(f->ext_bytes ? 0 : proto);
    b[off + 7] = 64;
    for (i = 0; i < 32; i++) {
      b[off + 8 + i] = (uint8_t)(i == 15 ? 1 : i == 31 ? 2 : (i % 16) < 2 ? 0x20 : 0);
    }
    off += 40;
    if (f->ext_bytes) {
      memset(&b[off], 0, (size_t)f->ext_bytes);
      b[off]     = (uint8_t)proto;
      b[off + 1] = (uint8_t)(f->ext_bytes / 8 - 1);
      off += f->ext_bytes;
    }
  } else {
    mi_put_be32(&b[off], 0x45000000u | ((PLAIN_DSCP << 2 | 1u) << 16) | (uint32_t)(20 + l4_len));
    mi_put_be32(&b[off + 4], 0x00010000u);
    mi_put_be32(&b[off + 8], 0x40000000u | ((uint32_t)proto << 16));
    mi_put_be32(&b[off + 12], 0x0A000001u);
    mi_put_be32(&b[off + 16], 0x0A000002u);
    mi_put_be16(&b[off + 10], mi_cksum_bytes(&b[off], 20));
    off += 20;
  }
  o->l4_off = off;
  len       = off + l4_len;
  memset(&b[off], 0, (size_t)(f->tcp ? 20 : 8));
  mi_put_be32(&b[off], 0x04D210E1u);
  if (f->tcp) {
    mi_put_be32(&b[off + 4], 0x01020304u);
    mi_put_be32(&b[off + 8], 0x0A0B0C0Du);
    mi_put_be32(&b[off + 12], 0x50180200u);
  } else {
    mi_put_be16(&b[off + 4], (uint16_t)l4_len);
  }
  for (i = off + (f->tcp ? 20 : 8); i < len; i++) {
    b[i] = (uint8_t)(i * 7 + 3);
  }
  if (f->tcp || !f->udp_zero) {
    mi_put_be16(&b[off + (f->tcp ? 16 : 6)], (uint16_t)(~l4_sum(b, f, o, l4_len) & 0xFFFFu));
  }
  return len;
}

static void sink_setup(void)
{
  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);
  set(MI_REG_SINK_PORTS, 0);
}

static mi_drv_source_t sink_source(uint16_t bitmap, int rhc)
{
  mi_drv_source_t source;

  source.shim_port = SHIM_PORT;
  source.shim_dscp = SHIM_DSCP;
  source.bitmap    = bitmap;
  source.rhc       = (uint8_t)rhc;
  source.domain    = 0x5A5A;
  return source;
}

/* Source, hops transit hops and a sink give back the plain frame. Returns
 * the block end at the sink. */
static int round_trip(const char *name, const plain_t *f, uint16_t bitmap, int hops)
{
  static uint8_t  plain[MI_MAX_BYTES];
  static uint8_t  bytes[MI_MAX_BYTES];
  mi_drv_source_t source = sink_source(bitmap, hops + 1);
  plain_offsets_t o;
  char            what[96];
  int             words  = mi_bitmap_words(bitmap);
  int             plain_len = plain_frame(f, plain, &o);
  int             len;
  int             shim_off;
  int             strips = (int)reg(MI_REG_COUNTERS + 4u * MI_CNT_SINK_STRIP);
  int             h;

  check_sums(name, plain, plain_len, f, &o);
  len = mi_drv_source_frame(&source, plain, plain_len, bytes);
  snprintf(what, sizeof(what), "%s source length", name);
  check(what, (uint64_t)len, (uint64_t)(plain_len + 12));
  if (len < 0) {
    return -1;
  }
  snprintf(what, sizeof(what), "%s source", name);
  check_sums(what, bytes, len, f, &o);
  shim_off = o.l4_off + (f->tcp ? 20 : 8);

  /* transit hops push their words */
  set(MI_REG_SINK_PORTS, ~SINK_PORT_BIT & 0xFFu);
  for (h = 0; h < hops; h++) {
    frame_start();
    frame_bytes(bytes, len);
    mi_model_frame(&frame_in, &frame_out);
    snprintf(what, sizeof(what), "%s hop %d words", name, h + 1);
    check(what, (uint64_t)frame_out.inserted_words, (uint64_t)words);
    memcpy(bytes, frame_out.bytes, (size_t)frame_out.len);
    len = frame_out.len;
    snprintf(what, sizeof(what), "%s hop %d", name, h + 1);
    check_sums(what, bytes, len, f, &o);
  }

  /* the sink strips the block */
  set(MI_REG_SINK_PORTS, SINK_PORT_BIT);
  frame_start();
  frame_bytes(bytes, len);
  mi_model_frame(&frame_in, &frame_out);
  snprintf(what, sizeof(what), "%s sink case", name);
  check(what, (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  snprintf(what, sizeof(what), "%s removed words", name);
  check(what, (uint64_t)frame_out.removed_words, (uint64_t)(3 + words * hops));
  snprintf(what, sizeof(what), "%s SINK_STRIP", name);
  check(what, reg(MI_REG_COUNTERS + 4u * MI_CNT_SINK_STRIP), (uint64_t)(strips + 1));
  snprintf(what, sizeof(what), "%s round trip", name);
  check(what, (uint64_t)(frame_out.len == plain_len &&
                         memcmp(frame_out.bytes, plain, (size_t)plain_len) == 0),
        1);
  set(MI_REG_SINK_PORTS, 0);
  return shim_off + 12 + 4 * words * hops;
}

/* A sink frame of IPv4 and UDP with its shim length set to words */
static int sink_frame(uint8_t *bytes, int payload, int words, plain_offsets_t *o)
{
  static uint8_t  plain[MI_MAX_BYTES];
  static const plain_t f = {0, 0, 0, 0, 0, 0};
  plain_t         g      = f;
  mi_drv_source_t source = sink_source(0xFFC0, 5);
  int             len;

  g.payload = payload;
  len       = mi_drv_source_frame(&source, plain, plain_frame(&g, plain, o), bytes);
  bytes[o->l4_off + 9] = (uint8_t)words;
  return len;
}

static void check_sink_error(const char *name, const uint8_t *bytes, int len)
{
  char     what[96];
  uint32_t errors = reg(MI_REG_COUNTERS + 4u * MI_CNT_SINK_ERR);

  frame_start();
  frame_bytes(bytes, len);
  mi_model_frame(&frame_in, &frame_out);
  snprintf(what, sizeof(what), "%s case", name);
  check(what, (uint64_t)frame_out.cover.tel_case, MI_TEL_SINK_ERR);
  snprintf(what, sizeof(what), "%s unchanged", name);
  check(what, (uint64_t)(frame_out.len == len && memcmp(frame_out.bytes, bytes, (size_t)len) == 0),
        1);
  snprintf(what, sizeof(what), "%s no export", name);
  check(what, (uint64_t)frame_out.has_report, 0);
  snprintf(what, sizeof(what), "%s SINK_ERR", name);
  check(what, reg(MI_REG_COUNTERS + 4u * MI_CNT_SINK_ERR), errors + 1u);
}

static void test_sink_errors(void)
{
  static uint8_t  bytes[MI_MAX_BYTES];
  plain_offsets_t o;
  int             len;
  int             words;

  sink_setup();
  set(MI_REG_CTRL, MI_CTRL_RPT);
  set(MI_REG_SINK_PORTS, SINK_PORT_BIT);

  /* shim lengths below 3 */
  for (words = 0; words < 3; words++) {
    char name[32];

    len = sink_frame(bytes, 40, words, &o);
    snprintf(name, sizeof(name), "shim length %d", words);
    check_sink_error(name, bytes, len);
  }

  /* a one-beat frame: the block may end at the last byte, not past it */
  len = sink_frame(bytes, 40, 14, &o);
  check("one-beat frame length", (uint64_t)len, 94);
  check_sink_error("block past a one-beat frame", bytes, len);
  len = sink_frame(bytes, 40, 13, &o);
  frame_start();
  frame_bytes(bytes, len);
  mi_model_frame(&frame_in, &frame_out);
  check("block at the frame end", (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  check("block at the frame end length", (uint64_t)frame_out.len, 42);
  check("block at the frame end export", (uint64_t)frame_out.has_report, 1);

  /* A three-beat frame takes its length from the IP header (412 bytes).
   * A block past that is the first case, and a block within it but past the
   * 290 bytes received the second. */
  len = sink_frame(bytes, 358, 100, &o);
  check("long frame length", (uint64_t)len, 412);
  check_sink_error("block past the IP length", bytes, 300);
  bytes[o.l4_off + 9] = 64;
  check_sink_error("block past the received frame", bytes, 290);
  frame_start();
  frame_bytes(bytes, 298);
  mi_model_frame(&frame_in, &frame_out);
  check("block at the received end", (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  check("block at the received end length", (uint64_t)frame_out.len, 42);
  check("block at the received end header-path length", (uint64_t)frame_out.hdr_len, 412);

  /* a sink frame counts in none of the transit counters */
  check("sink INSERTED", reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED), 0);
  check("sink TEL_MISMATCH", reg(MI_REG_COUNTERS + 4u * MI_CNT_TEL_MISMATCH), 0);
  check("sink HOP_EXCEEDED", reg(MI_REG_COUNTERS + 4u * MI_CNT_HOP_EXCEEDED), 0);
  check("sink MTU_EXCEEDED", reg(MI_REG_COUNTERS + 4u * MI_CNT_MTU_EXCEEDED), 0);
  check("SINK_STRIP", reg(MI_REG_COUNTERS + 4u * MI_CNT_SINK_STRIP), 2);
  check("SINK_ERR", reg(MI_REG_COUNTERS + 4u * MI_CNT_SINK_ERR), 6);

  /* hop_ml, rhc and the MTU are not checked at a sink */
  len = sink_frame(bytes, 40, 3, &o);
  bytes[o.l4_off + 14] = 0x0B;
  bytes[o.l4_off + 15] = 0;
  set(MI_REG_MTU + 4u * 5u, 60);
  frame_start();
  frame_bytes(bytes, len);
  mi_model_frame(&frame_in, &frame_out);
  check("no checks at a sink", (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  set(MI_REG_MTU + 4u * 5u, 9216);
}

/* A block that ends exactly at the window edge needs a shim offset that is
 * a multiple of 4, which Ethernet frames never have, so the UDP header is
 * parsed with two bytes more */
static void test_sink_window_edge(void)
{
  static uint8_t  bytes[MI_MAX_BYTES];
  static uint8_t  plain[MI_MAX_BYTES];
  plain_t         f = {0, 0, 0, 0, 260, 0};
  plain_offsets_t o;
  int             len;
  int             e;

  sink_setup();
  set(MI_REG_SINK_PORTS, SINK_PORT_BIT);
  for (e = 0; e < MI_PG_ENTRIES; e++) {
    mi_pg_entry_t *entry = &mi_model->bank[1].pg[e];

    if ((entry->keyx & 0xFFu) == MI_DRV_ST_UDP && (entry->keyx & 0x100u)) {
      entry->len = 10;
    }
  }
  len = plain_frame(&f, plain, &o);
  memcpy(bytes, plain, (size_t)len);
  mi_put_be16(&bytes[36], SHIM_PORT);
  mi_put_be32(&bytes[44], 0x10350000u | 0x10E1u);
  mi_put_be32(&bytes[48], 0x10000C00u);
  mi_put_be32(&bytes[52], 0xFFC05A5Au);
  mi_put_be16(&bytes[40], 0);
  mi_put_be16(&bytes[40], (uint16_t)(~l4_sum(bytes, &f, &o, len - 34) & 0xFFFFu));
  frame_start();
  frame_bytes(bytes, len);
  mi_model_frame(&frame_in, &frame_out);
  check("window edge case", (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  check("window edge length", (uint64_t)frame_out.len, (uint64_t)(len - 212));
  check("window edge port", mi_be16(&frame_out.bytes[36]), 0x10E1);
  check("window edge bytes behind", (uint64_t)memcmp(&frame_out.bytes[44], &bytes[256],
                                                     (size_t)(len - 256)), 0);
  check_sums("window edge", frame_out.bytes, frame_out.len, &f, &o);
}

/* Exports: version 2 header, every reason in one report, the clone up to
 * the block end; a sink error frame reports its flow watch reasons as a
 * transit frame; the control word's sink bit set and cleared by programs */
static void test_sink_report(void)
{
  static const uint32_t data[4] = {0x00000B00u, 0x00000900u, 0, 0};
  static const plain_t  deep    = {1, 0, 2, 64, 300, 0};
  static uint8_t        bytes[MI_MAX_BYTES];
  static uint8_t        plain[MI_MAX_BYTES];
  mi_drv_source_t       source = sink_source(0xFFC0, 30);
  plain_offsets_t       o;
  uint32_t              ops[16];
  int                   len;
  int                   h;
  int                   i;

  sink_setup();
  set(MI_REG_CTRL, MI_CTRL_RPT);
  for (i = 0; i < MI_TEMPLATE_WORDS; i++) {
    set(MI_REG_RPT_BASE + 0x40u + 4u * (uint32_t)i, 0x01010101u * (uint32_t)i);
  }

  /* export of a block of 39 words, without flow watch */
  set(MI_REG_SINK_PORTS, SINK_PORT_BIT);
  len = sink_frame(plain, 200, 39, &o);
  frame_start();
  frame_bytes(plain, len);
  mi_model_frame(&frame_in, &frame_out);
  check("export case", (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  check("export reasons", frame_out.rpt_reasons, 0x80);
  check("export collector", (uint64_t)frame_out.rpt_collector, 0);
  check("export length", (uint64_t)frame_out.rpt_len, 58 + 48 + 198);
  check("export header", mi_be32(&frame_out.rpt[42]), 0x2080C000u | 198u);
  check("export queue and length", mi_be32(&frame_out.rpt[54]), 0x07000000u | (uint32_t)len);
  check("export node word", mi_be32(&frame_out.rpt[58]), 0x11223344u);
  check("export clone", (uint64_t)memcmp(&frame_out.rpt[106], plain, 198), 0);
  check("export IPv4 length", mi_be16(&frame_out.rpt[16]), 58 + 48 + 198 - 14);
  check("export UDP length", mi_be16(&frame_out.rpt[38]), 58 + 48 + 198 - 34);

  /* the longest stack exported whole, ten beats */
  len = mi_drv_source_frame(&source, plain, plain_frame(&deep, plain, &o), bytes);
  set(MI_REG_SINK_PORTS, 0);
  for (h = 0; h < 21; h++) {
    frame_start();
    frame_bytes(bytes, len);
    mi_model_frame(&frame_in, &frame_out);
    memcpy(bytes, frame_out.bytes, (size_t)frame_out.len);
    len = frame_out.len;
  }
  set(MI_REG_SINK_PORTS, SINK_PORT_BIT);
  frame_start();
  frame_bytes(bytes, len);
  mi_model_frame(&frame_in, &frame_out);
  check("deep export length", (uint64_t)frame_out.rpt_len, 58 + 48 + 1154);
  check("deep export beats", (uint64_t)((frame_out.rpt_len + 127) / 128), 10);
  check("deep export header", mi_be32(&frame_out.rpt[42]), 0x2080C000u | 1154u);
  check("deep export clone", (uint64_t)memcmp(&frame_out.rpt[106], bytes, 1154), 0);

  /* flow watch on: new flow and sink export in one report, and a sink
   * error frame with only its flow watch reason */
  set(MI_REG_CTRL, MI_CTRL_FW | MI_CTRL_RPT);
  set(MI_REG_FW_HASH_SEL, 0x80000000u | (MI_DRV_C_L4 + 2));
  memset(ops, 0, sizeof(ops));
  ops[0] = mi_drv_op(9, 0, mi_drv_opnd(1, 0), mi_drv_opnd(1, 1), 0);
  mi_drv_program(&bus, 0, 0, ops, 0, 0);
  mi_drv_stage_default(&bus, 0, 0, data);
  mi_drv_stage_enable(&bus, 0, 1);
  len = sink_frame(plain, 200, 39, &o);
  frame_start();
  frame_bytes(plain, len);
  mi_model_frame(&frame_in, &frame_out);
  check("export with flow reasons", frame_out.rpt_reasons, 0x84);
  check("export with flow reasons collector", (uint64_t)frame_out.rpt_collector, 1);
  check("export with flow reasons header", mi_be32(&frame_out.rpt[42]), 0x2084C000u | 198u);
  plain[o.l4_off + 9] = 2;
  frame_start();
  frame_bytes(plain, len);
  mi_model_frame(&frame_in, &frame_out);
  check("sink error case", (uint64_t)frame_out.cover.tel_case, MI_TEL_SINK_ERR);
  check("sink error reasons", frame_out.rpt_reasons, 0x04);
  check("sink error report header", mi_be32(&frame_out.rpt[42]), 0x2004C000u | 128u);
  check("sink error report length", (uint64_t)frame_out.rpt_len, 58 + 48 + 128);
  check("sink error clone", (uint64_t)memcmp(&frame_out.rpt[106], plain, 128), 0);

  /* a program clears the sink bit of a sink port, and sets it elsewhere */
  ops[0] = mi_drv_op(9, 0, mi_drv_opnd(2, 0), mi_drv_opnd(1, 1), 0);
  ops[1] = mi_drv_op(9, 0, mi_drv_opnd(1, 2), mi_drv_opnd(1, 3), 0);
  mi_drv_program(&bus, 0, 0, ops, 0, 0);
  {
    uint32_t toggle[4] = {0, 0, 0x1000u, 0};

    mi_drv_stage_default(&bus, 0, 0, toggle);
  }
  len = sink_frame(plain, 40, 3, &o);
  frame_start();
  frame_bytes(plain, len);
  mi_model_frame(&frame_in, &frame_out);
  check("sink bit cleared", (uint64_t)frame_out.cover.tel_case, MI_TEL_INSERTED);
  set(MI_REG_SINK_PORTS, 0);
  {
    uint32_t toggle[4] = {0, 0, 0x1000u, 0x1000u};

    mi_drv_stage_default(&bus, 0, 0, toggle);
  }
  frame_start();
  frame_bytes(plain, len);
  mi_model_frame(&frame_in, &frame_out);
  check("sink bit set", (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  check("sink bit set length", (uint64_t)frame_out.len, (uint64_t)(len - 12));
  check("SINK_PORTS mask", (uint64_t)(mi_model_reg_write(MI_REG_SINK_PORTS, 0xFFFFFFFFu, 0xF) == 0 &&
                                      reg(MI_REG_SINK_PORTS) == 0xFFu), 1);
}

/* Containers written in front of the block and inside it: the first stay,
 * the second leave with the block, and every checksum holds */
static void test_sink_write_back(void)
{
  static const uint32_t data[4] = {0, 0, 0, 0};
  static uint8_t        bytes[MI_MAX_BYTES];
  static uint8_t        plain[MI_MAX_BYTES];
  plain_t               f      = {0, 0, 0, 0, 40, 0};
  mi_drv_source_t       source = sink_source(0xFFC0, 5);
  plain_offsets_t       o;
  uint32_t              ops[16];
  int                   plain_len;
  int                   len;

  sink_setup();
  set(MI_REG_SINK_PORTS, SINK_PORT_BIT);
  memset(ops, 0, sizeof(ops));
  ops[0] = mi_drv_op(1, MI_DRV_C_IP + 1, mi_drv_opnd(3, 0), mi_drv_opnd(2, 0x55), 0);
  ops[1] = mi_drv_op(1, MI_DRV_C_TEL, mi_drv_opnd(3, 0), mi_drv_opnd(2, 0x66), 0);
  mi_drv_program(&bus, 0, 0, ops, 0, 0);
  mi_drv_stage_default(&bus, 0, 0, data);
  mi_drv_stage_enable(&bus, 0, 1);
  plain_len = plain_frame(&f, plain, &o);
  len       = mi_drv_source_frame(&source, plain, plain_len, bytes);
  frame_start();
  frame_bytes(bytes, len);
  mi_model_frame(&frame_in, &frame_out);
  check("write-back strip case", (uint64_t)frame_out.cover.tel_case, MI_TEL_STRIPPED);
  check("write-back strip length", (uint64_t)frame_out.len, (uint64_t)plain_len);
  check("word in front written", mi_be32(&frame_out.bytes[o.ip_off + 4]), 0x55);
  check("bytes behind the block", (uint64_t)memcmp(&frame_out.bytes[o.l4_off + 8],
                                                   &plain[o.l4_off + 8], 40), 0);
  check_sums("write-back strip", frame_out.bytes, frame_out.len, &f, &o);
}

/* The edit on its own: a strip without a carrier restores nothing, and a
 * checksum of a header inside the block is left alone */
static void test_strip_edit(void)
{
  static mi_edit_t edit;
  uint8_t          in[64];
  uint8_t          out[64];
  int              len;
  int              i;

  for (i = 0; i < 64; i++) {
    in[i] = (uint8_t)(i + 1);
  }
  memset(&edit, 0, sizeof(edit));
  edit.shim_off      = 8;
  edit.strip         = 1;
  edit.strip_words   = 4;
  edit.hdr[0].valid  = 1;
  edit.hdr[0].hclass = MI_CLASS_UDP;
  edit.hdr[0].offset = 12;
  len                = mi_model_edit(in, 40, &edit, out);
  check("strip edit length", (uint64_t)len, 24);
  check("strip edit front", (uint64_t)memcmp(out, in, 8), 0);
  check("strip edit behind", (uint64_t)memcmp(&out[8], &in[24], 16), 0);

  /* a UDP carrier in front: port restored, length down by 16 */
  edit.hdr[0].offset = 0;
  in[6]              = 0;
  in[7]              = 0;
  len                = mi_model_edit(in, 40, &edit, out);
  check("strip edit carrier port", mi_be16(&out[2]), mi_be16(&in[10]));
  check("strip edit carrier length", mi_be16(&out[4]), (uint16_t)(mi_be16(&in[4]) - 16));
  check("strip edit zero checksum", mi_be16(&out[6]), 0);
  check("strip edit carrier length out", (uint64_t)len, 24);
}

static void test_sink_round_trip(void)
{
  static const plain_t ipv4_udp      = {0, 0, 0, 0, 40, 0};
  static const plain_t ipv4_udp_zero = {0, 0, 0, 0, 41, 1};
  static const plain_t ipv6_udp      = {1, 0, 0, 0, 40, 0};
  static const plain_t ipv6_udp_zero = {1, 0, 0, 0, 40, 1};
  static const plain_t ipv4_tcp      = {0, 1, 1, 0, 33, 0};
  static const plain_t ipv6_tcp      = {1, 1, 2, 8, 60, 0};
  static const plain_t deep          = {1, 0, 2, 64, 300, 0};
  int                  h;

  sink_setup();

  /* block ends before, just before, across and past byte 256 */
  check("IPv4 UDP four hops end", (uint64_t)round_trip("IPv4 UDP 4x12", &ipv4_udp, 0xFFC0, 4), 246);
  check("IPv4 UDP 5x10 end", (uint64_t)round_trip("IPv4 UDP 5x10", &ipv4_udp, 0xF7C0, 5), 254);
  check("IPv4 UDP 17x3 end", (uint64_t)round_trip("IPv4 UDP 17x3", &ipv4_udp, 0xE000, 17), 258);
  check("IPv6 UDP 23x2 end", (uint64_t)round_trip("IPv6 UDP 23x2", &ipv6_udp, 0x0800, 23), 258);
  check("IPv4 UDP five hops end", (uint64_t)round_trip("IPv4 UDP 5x12", &ipv4_udp, 0xFFC0, 5), 294);
  check("IPv6 UDP four hops end", (uint64_t)round_trip("IPv6 UDP 4x12", &ipv6_udp, 0xFFC0, 4), 266);

  /* every hop count from one to six, UDP checksum zero and nonzero, TCP */
  for (h = 1; h <= 6; h++) {
    round_trip("IPv4 UDP zero", &ipv4_udp_zero, 0xE000, h);
    round_trip("IPv6 UDP zero", &ipv6_udp_zero, 0x8000, h);
    round_trip("IPv4 TCP", &ipv4_tcp, 0xF000, h);
    round_trip("IPv6 TCP", &ipv6_tcp, 0x7FC0, h);
  }

  /* a source block with no hop words, and the longest block, which ends in
   * the tenth beat */
  round_trip("IPv4 TCP no hops", &ipv4_tcp, 0xFFC0, 0);
  check("longest block end", (uint64_t)round_trip("deep 21x12", &deep, 0xFFC0, 21), 1154);
  check("longest block beats", (uint64_t)(1153 / 128), 9);
  check("sink model errors", (uint64_t)mi_model_errors(), 0);
}

/* ========================================================================= */
/* Checksums and CRC                                                         */
/* ========================================================================= */

static void test_checksum(void)
{
  static const uint8_t rfc1071[8] = {0x00, 0x01, 0xF2, 0x03, 0xF4, 0xF5, 0xF6, 0xF7};
  static const uint8_t ipv4[20]   = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40,
                                     0x00, 0x40, 0x11, 0x00, 0x00, 0xC0, 0xA8,
                                     0x00, 0x01, 0xC0, 0xA8, 0x00, 0xC7};
  static mi_edit_t     edit;
  uint8_t              in[64];
  uint8_t              out[128];
  int                  len;

  check("RFC 1071 example sum", mi_cksum_bytes(rfc1071, 8), 0x220D);
  check("IPv4 header checksum", mi_cksum_bytes(ipv4, 20), 0xB861);

  /* RFC 1624 example: HC 0xDD2F, m 0x5555 to m' 0x3285 gives 0x0000 */
  memset(in, 0, sizeof(in));
  memset(&edit, 0, sizeof(edit));
  edit.shim_off = -1;
  in[0]  = 0x45;
  in[4]  = 0x55;
  in[5]  = 0x55;
  in[10] = 0xDD;
  in[11] = 0x2F;
  edit.hdr[0].valid     = 1;
  edit.hdr[0].hclass    = MI_CLASS_IPV4;
  edit.hdr[0].offset    = 0;
  edit.cont[0].valid     = 1;
  edit.cont[0].offset    = 4;
  edit.cont[0].byte_mask = 0xC;
  edit.cont[0].value     = 0x3285FFFFu;
  edit.cont[0].dirty     = 1;
  len = mi_model_edit(in, 40, &edit, out);
  check("RFC 1624 length", (uint64_t)len, 40);
  check("RFC 1624 written word", mi_be16(&out[4]), 0x3285);
  check("RFC 1624 untouched byte", out[6], 0x00);
  check("RFC 1624 IPv4 result", mi_be16(&out[10]), 0x0000);

  /* The same sum in a UDP checksum leaves as 0xFFFF */
  memset(in, 0, sizeof(in));
  in[0]  = 0x45;
  in[26] = 0xDD;
  in[27] = 0x2F;
  in[28] = 0x55;
  in[29] = 0x55;
  edit.hdr[0].valid   = 1;
  edit.hdr[0].hclass  = MI_CLASS_IPV4;
  edit.hdr[0].offset  = 0;
  edit.hdr[1].valid   = 1;
  edit.hdr[1].hclass  = MI_CLASS_UDP;
  edit.hdr[1].offset  = 20;
  edit.cont[0].offset = 28;
  len = mi_model_edit(in, 40, &edit, out);
  check("UDP zero result length", (uint64_t)len, 40);
  check("UDP result 0x0000 sent as 0xFFFF", mi_be16(&out[26]), 0xFFFF);
  check("IPv4 checksum unchanged", mi_be16(&out[10]), 0x0000);

  /* A UDP checksum of zero on input stays zero */
  in[26] = 0;
  in[27] = 0;
  len    = mi_model_edit(in, 40, &edit, out);
  check("UDP zero stays zero", mi_be16(&out[26]), 0x0000);

  /* skip leaves the bytes alone */
  edit.skip = 1;
  len       = mi_model_edit(in, 40, &edit, out);
  check("skip length", (uint64_t)len, 40);
  check("skip bytes", (uint64_t)memcmp(in, out, 40), 0);
}

/* A checksum field written by a container, with nothing else changed in its
 * span, leaves in the form written (UDP 0x0000 goes out as 0xFFFF) */
static uint16_t form_after(int hclass, int inner, int field_off, uint16_t input,
                           uint16_t written)
{
  static mi_edit_t edit;
  uint8_t          in[128];
  uint8_t          out[192];
  int              l4  = inner ? 20 + 8 + 8 + 14 + 20 : 20;
  int              len = 120;
  int              c   = 0;

  memset(in, 0, sizeof(in));
  memset(&edit, 0, sizeof(edit));
  edit.shim_off = -1;
  in[0] = 0x45;
  in[9] = inner ? 17 : (uint8_t)(hclass == MI_CLASS_UDP ? 17 : 6);
  edit.hdr[0].valid  = 1;
  edit.hdr[0].hclass = MI_CLASS_IPV4;
  edit.hdr[0].offset = 0;
  if (inner) {
    /* outer UDP with checksum zero, VXLAN, inner Ethernet and IPv4 */
    edit.hdr[1].valid  = 1;
    edit.hdr[1].hclass = MI_CLASS_UDP;
    edit.hdr[1].offset = 20;
    in[36 + 14] = 0x45;
    in[36 + 14 + 9] = 6;
    edit.hdr[2].valid  = 1;
    edit.hdr[2].hclass = MI_CLASS_IPV4;
    edit.hdr[2].offset = 36 + 14;
  }
  edit.hdr[3].valid  = 1;
  edit.hdr[3].hclass = hclass;
  edit.hdr[3].offset = l4;
  if (hclass == MI_CLASS_TCP) {
    in[l4 + 12] = 0x50;
  }
  for (c = 0; c < len; c += 7) {
    if (c > l4 + 20) {
      in[c] = (uint8_t)(c * 13);
    }
  }
  mi_put_be16(&in[field_off], input);
  edit.cont[0].valid     = 1;
  edit.cont[0].offset    = field_off;
  edit.cont[0].byte_mask = 0xC;
  edit.cont[0].value     = (uint32_t)written << 16;
  edit.cont[0].dirty     = 1;
  if (mi_model_edit(in, len, &edit, out) != len) {
    check("checksum form length", 0, 1);
  }
  if (inner) {
    check("checksum form outer UDP zero kept", mi_be16(&out[26]), 0x0000);
  }
  return mi_be16(&out[field_off]);
}

static void test_checksum_form(void)
{
  check("TCP written 0xFFFF", form_after(MI_CLASS_TCP, 0, 36, 0x1234, 0xFFFF), 0xFFFF);
  check("TCP written 0x0000", form_after(MI_CLASS_TCP, 0, 36, 0x1234, 0x0000), 0x0000);
  check("TCP 0xFFFF over 0x0000", form_after(MI_CLASS_TCP, 0, 36, 0x0000, 0xFFFF), 0xFFFF);
  check("TCP 0x0000 over 0xFFFF", form_after(MI_CLASS_TCP, 0, 36, 0xFFFF, 0x0000), 0x0000);
  check("IPv4 written 0x0000", form_after(MI_CLASS_TCP, 0, 10, 0xABCD, 0x0000), 0x0000);
  check("IPv4 written 0xFFFF", form_after(MI_CLASS_TCP, 0, 10, 0xABCD, 0xFFFF), 0xFFFF);
  check("UDP written 0x0000", form_after(MI_CLASS_UDP, 0, 26, 0x1111, 0x0000), 0xFFFF);
  check("UDP written 0xFFFF", form_after(MI_CLASS_UDP, 0, 26, 0x1111, 0xFFFF), 0xFFFF);
  check("inner TCP written 0xFFFF",
        form_after(MI_CLASS_TCP, 1, 70 + 16, 0x2222, 0xFFFF), 0xFFFF);
  check("inner TCP written 0x0000",
        form_after(MI_CLASS_TCP, 1, 70 + 16, 0x2222, 0x0000), 0x0000);
  check("inner IPv4 written 0x0000",
        form_after(MI_CLASS_TCP, 1, 50 + 10, 0x3333, 0x0000), 0x0000);
  check("inner IPv4 written 0xFFFF",
        form_after(MI_CLASS_TCP, 1, 50 + 10, 0x3333, 0xFFFF), 0xFFFF);
}

static void test_crc(void)
{
  static const uint32_t key[4] = {0x76543210u, 0xFEDCBA98u, 0x89ABCDEFu, 0x01234567u};
  static const uint32_t flow[2] = {0x11111111u, 0x22222222u};

  check("CRC bank 0", mi_crc32_key(MI_EM_POLY0, key), 0x43CC38CAu);
  check("CRC bank 1", mi_crc32_key(MI_EM_POLY1, key), 0xF37390A2u);
  check("row bank 0", mi_crc32_key(MI_EM_POLY0, key) & 511u, 202);
  check("row bank 1", mi_crc32_key(MI_EM_POLY1, key) & 511u, 162);
  check("flow CRC", mi_crc32_words(MI_EM_POLY0, flow, 2), 0x474DC873u);
}

/* ========================================================================= */
/* Telemetry                                                                 */
/* ========================================================================= */

static void test_bitmap12(void)
{
  static const uint32_t counts[8] = {0, 0, 0, 0, 0, 1000, 0, 0};

  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);
  set(MI_REG_UTIL_K, 1);
  set(MI_REG_TMD_USER_CONT, 0);
  mi_model_util_interval(counts);

  frame_start();
  frame_hex(frame_bitmap12);
  frame_in.util_epoch = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("bitmap12 words", (uint64_t)frame_out.inserted_words, 12);
  check("bitmap12 err", (uint64_t)frame_out.err, 0);
  check_bytes("bitmap12 frame", frame_out.bytes, frame_out.len,
              "02000000000102000000000208004500006200010000401166880a0000010a000002"
              "04d21388004e9df2100f123410000c04ffc000421122334401020005000065440701"
              "abcd0000123456789abc000012345679000001abcd00000001f40001234502000000"
              "a0a1a2a3a4a5a6a7a8a9");
  check("INSERTED", reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED), 1);
  check("TX_FRAMES", reg(MI_REG_COUNTERS + 4u * MI_CNT_TX_FRAMES), 1);

  /* rhc zero sets E and inserts nothing */
  frame_start();
  frame_hex(frame_bitmap12);
  frame_in.data[49]   = 0x00;
  frame_in.util_epoch = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("E frame length", (uint64_t)frame_out.len, 64);
  check("E bit", mi_be32(&frame_out.bytes[46]), 0x12000C00u);
  check("HOP_EXCEEDED", reg(MI_REG_COUNTERS + 4u * MI_CNT_HOP_EXCEEDED), 1);

  /* MTU of port 5 one byte short of the grown frame */
  set(MI_REG_MTU + 4u * 5u, 111);
  frame_start();
  frame_hex(frame_bitmap12);
  frame_in.util_epoch = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("M frame length", (uint64_t)frame_out.len, 64);
  check("M bit", mi_be32(&frame_out.bytes[46]), 0x11000C05u);
  check("MTU_EXCEEDED", reg(MI_REG_COUNTERS + 4u * MI_CNT_MTU_EXCEEDED), 1);
  set(MI_REG_MTU + 4u * 5u, 112);
  frame_start();
  frame_hex(frame_bitmap12);
  frame_in.util_epoch = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("MTU reached exactly", (uint64_t)frame_out.len, 112);

  /* hop_ml that disagrees with the bitmap */
  frame_start();
  frame_hex(frame_bitmap12);
  frame_in.data[48]   = 0x0B;
  frame_in.util_epoch = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("mismatch length", (uint64_t)frame_out.len, 64);
  check("TEL_MISMATCH", reg(MI_REG_COUNTERS + 4u * MI_CNT_TEL_MISMATCH), 1);
}

static void test_udp_zero(void)
{
  default_program();
  frame_start();
  frame_hex("02000000000102000000000208004500003200010000401166b80a0000010a000002"
            "04d21388001e0000100312341000010520000042a0a1a2a3a4a5a6a7a8a9");
  frame_in.sb.ig_ts    = 0xFFFFFFFFFF00ull;
  frame_in.egress_time = 0x0001000000000100ull;
  mi_model_frame(&frame_in, &frame_out);
  check_bytes("UDP zero frame", frame_out.bytes, frame_out.len,
              "02000000000102000000000208004500003600010000401166b40a0000010a000002"
              "04d213880022000010041234100001042000004200000200a0a1a2a3a4a5a6a7a8a9");
}

static void test_latency(void)
{
  static const struct {
    uint64_t ig_ts;
    uint64_t egress;
    uint32_t latency;
  } cases[] = {
      {0xFFFFFFFFFF00ull, 0x0001000000000100ull, 0x00000200u},
      {0x000000000000ull, 0x00000000FFFFFFFFull, 0xFFFFFFFFu},
      {0x000000000000ull, 0x0000000100000000ull, 0xFFFFFFFFu},
      {0x000000000010ull, 0x0000000100000005ull, 0xFFFFFFF5u},
      {0x800000000000ull, 0x0000800000000001ull, 0x00000001u},
      {0x000000000005ull, 0x0000000000000004ull, 0xFFFFFFFFu},
  };
  char what[64];
  int  i;

  default_program();
  for (i = 0; i < (int)(sizeof(cases) / sizeof(cases[0])); i++) {
    frame_start();
    frame_hex(frame_bitmap12);
    frame_in.data[48]    = 0x01;
    frame_in.data[50]    = 0x20;
    frame_in.data[51]    = 0x00;
    frame_in.sb.ig_ts    = cases[i].ig_ts;
    frame_in.egress_time = cases[i].egress;
    mi_model_frame(&frame_in, &frame_out);
    snprintf(what, sizeof(what), "latency case %d", i);
    check(what, mi_be32(&frame_out.bytes[54]), cases[i].latency);
  }
}

/* 1,000-byte frame: the length comes from the IPv4 header */
static void jumbo_frame(void)
{
  static uint8_t bytes[1000];
  static const char *headers =
      "02000000000102000000000208004500"
      "03da00010000401163100a0000010a000002"
      "04d2138803c68405"
      "100312341000010580000042";
  int len = hex_bytes(headers, bytes);
  int i;

  for (i = 0; len + i < 1000; i++) {
    bytes[len + i] = (uint8_t)(i * 7);
  }
  frame_start();
  frame_bytes(bytes, 1000);
}

static void test_jumbo(void)
{
  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);
  set(MI_REG_MTU + 4u * 5u, 1003);
  jumbo_frame();
  mi_model_frame(&frame_in, &frame_out);
  check("jumbo header-path length", (uint64_t)frame_out.hdr_len, 1000);
  check("jumbo over MTU length", (uint64_t)frame_out.len, 1000);
  check("jumbo M bit", mi_be32(&frame_out.bytes[46]), 0x11000105u);

  set(MI_REG_MTU + 4u * 5u, 1004);
  jumbo_frame();
  mi_model_frame(&frame_in, &frame_out);
  check("jumbo at MTU length", (uint64_t)frame_out.len, 1004);
  check("jumbo IPv4 length", mi_be16(&frame_out.bytes[16]), 990);
  check("jumbo IPv4 checksum", mi_be16(&frame_out.bytes[24]), 0x630C);
  check("jumbo UDP length", mi_be16(&frame_out.bytes[38]), 970);
  check("jumbo UDP checksum", mi_be16(&frame_out.bytes[40]), 0x3F97);
  check("jumbo node word", mi_be32(&frame_out.bytes[54]), 0x11223344u);
  check("jumbo last byte", frame_out.bytes[1003], (uint8_t)(945 * 7));
}

/* A frame past 16,383 bytes leaves whole, and only its length saturates */
static void test_oversize(void)
{
  static uint8_t bytes[17000];
  int            i;

  default_program();
  for (i = 0; i < 17000; i++) {
    bytes[i] = (uint8_t)(i * 13);
  }
  bytes[12] = 0x88;
  bytes[13] = 0xB5;
  frame_start();
  frame_bytes(bytes, 17000);
  mi_model_frame(&frame_in, &frame_out);
  check("oversize length", (uint64_t)frame_out.len, 17000);
  check("oversize giant", (uint64_t)frame_out.err, 1);
  check("oversize last byte", frame_out.bytes[16999], (uint8_t)(16999 * 13));

  /* a saturated length is a late giant at GIANT_LIMIT 16,383 as well */
  set(MI_REG_GIANT_LIMIT, 16383);
  frame_start();
  frame_bytes(bytes, 16383);
  mi_model_frame(&frame_in, &frame_out);
  check("16,383 bytes at the giant limit", (uint64_t)frame_out.err, 0);
  check("RX_GIANT before saturation", reg(MI_REG_COUNTERS + 4u * MI_CNT_RX_GIANT), 1);
  frame_start();
  frame_bytes(bytes, 16384);
  mi_model_frame(&frame_in, &frame_out);
  check("16,384 bytes length", (uint64_t)frame_out.len, 16384);
  check("16,384 bytes at the giant limit", (uint64_t)frame_out.err, 1);
  check("16,384 bytes late", (uint64_t)frame_out.bypass, 0);
  check("RX_GIANT after saturation", reg(MI_REG_COUNTERS + 4u * MI_CNT_RX_GIANT), 2);
}

/* IP lengths past MD_LENGTH saturate to 16,383 */
static void test_length_saturation(void)
{
  static const struct {
    uint16_t ip_len;
    int      hdr_len;
  } cases[] = {{16369, 16383}, {16370, 16383}, {0xFFFF, 16383}, {16000, 16014}};
  char what[64];
  int  i;

  default_program();
  for (i = 0; i < (int)(sizeof(cases) / sizeof(cases[0])); i++) {
    jumbo_frame();
    mi_put_be16(&frame_in.data[16], cases[i].ip_len);
    mi_model_frame(&frame_in, &frame_out);
    snprintf(what, sizeof(what), "IPv4 length %u header-path length", cases[i].ip_len);
    check(what, (uint64_t)frame_out.hdr_len, (uint64_t)cases[i].hdr_len);
    snprintf(what, sizeof(what), "IPv4 length %u M bit", cases[i].ip_len);
    check(what, mi_be32(&frame_out.bytes[46]), 0x11000105u);
  }

  /* IPv6 payload length 0xFFFF and 16,329, which reaches 16,383 exactly */
  for (i = 0; i < 2; i++) {
    static uint8_t bytes[400];
    int            len = hex_bytes("02000000000102000000000286dd6000000000001111"
                                   "20010db8000000000000000000000001"
                                   "20010db8000000000000000000000002"
                                   "04d21388000000001003123410000105f0000042",
                                   bytes);

    memset(&bytes[len], 0x5A, sizeof(bytes) - (size_t)len);
    mi_put_be16(&bytes[18], i == 0 ? 0xFFFF : 16329);
    frame_start();
    frame_bytes(bytes, (int)sizeof(bytes));
    mi_model_frame(&frame_in, &frame_out);
    check(i == 0 ? "IPv6 payload 0xFFFF header-path length" : "IPv6 payload 16,329",
          (uint64_t)frame_out.hdr_len, 16383);
  }
}

/* ========================================================================= */
/* Telemetry block                                                           */
/* ========================================================================= */

static int entry_of_class(int hclass)
{
  int e;

  for (e = 0; e < MI_PG_ENTRIES; e++) {
    const mi_pg_entry_t *entry = &mi_model->bank[1].pg[e];

    if (((entry->keyx >> 31) & 1u) && (int)((entry->next >> 28) & 7u) == hclass) {
      return e;
    }
  }
  return -1;
}

/* An entry of state, taking any key, to next state, instance, class and a
 * fixed header length */
static void any_entry(int e, uint32_t state, uint32_t next, int instance, int hclass, int len)
{
  mi_pg_entry_t *entry = &mi_model->bank[1].pg[e];

  entry->key   = 0;
  entry->keyx  = 0x80000000u | state;
  entry->mask  = 0;
  entry->maskx = 0xFFu;
  entry->next  = next | ((uint32_t)instance << 24) | ((uint32_t)hclass << 28);
  entry->len   = (uint32_t)len;
}

/* IPv4 and UDP to port 5000 with a bytes-long prefix of other bytes in front
 * of the shim, a 4-word bitmap and rhc 5, 80 bytes in all */
static void block_frame(int prefix)
{
  static uint8_t bytes[80];
  int            len = hex_bytes("02000000000102000000000208004500004200010000401100000a0000010a000002"
                                 "04d21388002e0000",
                                 bytes);
  int            i;

  for (i = 0; i < prefix; i += 4) {
    mi_put_be32(&bytes[len + i], i == 0 ? 0x10031234u : 0xDEADBEEFu);
  }
  len += prefix;
  mi_put_be32(&bytes[len], 0x10031234u);
  mi_put_be32(&bytes[len + 4], 0x10000405u);
  mi_put_be32(&bytes[len + 8], 0xF0000042u);
  for (i = len + 12; i < 80; i++) {
    bytes[i] = (uint8_t)(0xA0 + i);
  }
  frame_start();
  frame_bytes(bytes, 80);
}

/* Frame edited at the shim at shim_off, or left as received */
static void check_block(const char *name, int shim_off)
{
  char what[80];

  mi_model_frame(&frame_in, &frame_out);
  if (shim_off < 0) {
    snprintf(what, sizeof(what), "%s unchanged", name);
    check(what, (uint64_t)(frame_out.len == 80 && memcmp(frame_out.bytes, frame_in.data, 80) == 0),
          1);
    return;
  }
  snprintf(what, sizeof(what), "%s length", name);
  check(what, (uint64_t)frame_out.len, 96);
  snprintf(what, sizeof(what), "%s shim", name);
  check(what, mi_be32(&frame_out.bytes[shim_off]), 0x10071234u);
  snprintf(what, sizeof(what), "%s telemetry word 0", name);
  check(what, mi_be32(&frame_out.bytes[shim_off + 4]), 0x10000404u);
  snprintf(what, sizeof(what), "%s node word", name);
  check(what, mi_be32(&frame_out.bytes[shim_off + 12]), 0x11223344u);
  snprintf(what, sizeof(what), "%s IPv4 length", name);
  check(what, mi_be16(&frame_out.bytes[16]), 0x52);
  snprintf(what, sizeof(what), "%s UDP length", name);
  check(what, mi_be16(&frame_out.bytes[38]), 0x3E);
  snprintf(what, sizeof(what), "%s bytes in front", name);
  check(what, (uint64_t)memcmp(&frame_out.bytes[42], &frame_in.data[42], (size_t)(shim_off - 42)),
        0);
}

static void test_block(void)
{
  uint32_t shim_state;
  uint32_t tel_state;
  uint32_t inserted;
  int      shim_entry;
  int      tel_entry;
  int      free_entry;

  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);
  shim_entry = entry_of_class(MI_CLASS_SHIM);
  tel_entry  = entry_of_class(MI_CLASS_TEL);
  free_entry = mi_drv_default_edges();
  shim_state = mi_model->bank[1].pg[shim_entry].keyx & 0xFFu;
  tel_state  = mi_model->bank[1].pg[tel_entry].keyx & 0xFFu;

  /* the default program edits at the shim */
  block_frame(0);
  check_block("block", 42);
  inserted = reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED);
  check("block INSERTED", inserted, 1);

  /* a header behind the telemetry header in the instance of the telemetry
   * header, then of the shim, leaves the block where it was */
  any_entry(tel_entry, tel_state, 0x40, MI_DRV_INST_TEL, MI_CLASS_TEL, 8);
  any_entry(free_entry, 0x40, 0, MI_DRV_INST_TEL, MI_CLASS_OTHER, 4);
  block_frame(0);
  check_block("telemetry instance reused", 42);
  any_entry(free_entry, 0x40, 0, MI_DRV_INST_SHIM, MI_CLASS_OTHER, 4);
  block_frame(0);
  check_block("shim instance reused", 42);
  check("reused INSERTED", reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED), inserted + 2);
  any_entry(tel_entry, tel_state, 0, MI_DRV_INST_TEL, MI_CLASS_TEL, 8);

  /* a shim parsed at 8 bytes gives no block and no count */
  any_entry(shim_entry, shim_state, tel_state, MI_DRV_INST_SHIM, MI_CLASS_SHIM, 8);
  block_frame(0);
  check_block("shim of 8 bytes", -1);

  /* behind it, a shim of 4 bytes and its telemetry header are the block */
  any_entry(shim_entry, shim_state, 0x40, MI_DRV_INST_SHIM, MI_CLASS_SHIM, 8);
  any_entry(free_entry, 0x40, tel_state, 13, MI_CLASS_SHIM, 4);
  block_frame(8);
  check_block("second shim", 50);
  check("shim of 8 bytes INSERTED", reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED), inserted + 3);

  /* a header of no bytes between the shim and the telemetry header: the
   * telemetry header starts 4 bytes behind the shim but is not the next
   * recorded header */
  any_entry(shim_entry, shim_state, 0x40, MI_DRV_INST_SHIM, MI_CLASS_SHIM, 4);
  any_entry(free_entry, 0x40, tel_state, 13, MI_CLASS_OTHER, 0);
  block_frame(0);
  check_block("empty header between", -1);
  check("no block INSERTED", reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED), inserted + 3);
  check("no block TEL_MISMATCH", reg(MI_REG_COUNTERS + 4u * MI_CNT_TEL_MISMATCH), 0);
  check("no block MTU_EXCEEDED", reg(MI_REG_COUNTERS + 4u * MI_CNT_MTU_EXCEEDED), 0);

  /* a telemetry header parsed at 4 bytes is too short for a block */
  any_entry(shim_entry, shim_state, tel_state, MI_DRV_INST_SHIM, MI_CLASS_SHIM, 4);
  any_entry(tel_entry, tel_state, 0, MI_DRV_INST_TEL, MI_CLASS_TEL, 4);
  block_frame(0);
  check_block("telemetry header of 4 bytes", -1);
  check("short telemetry header INSERTED", reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED), inserted + 3);
}

/* A shim behind a header that is not IP: the length is known only for a
 * frame complete at its slot */
static void test_length_unknown(void)
{
  static uint8_t bytes[600];
  int            eth_any = -1;
  int            len;
  int            e;

  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);
  for (e = 0; e < MI_PG_ENTRIES; e++) {
    const mi_pg_entry_t *entry = &mi_model->bank[1].pg[e];

    if ((entry->keyx & 0x800000FFu) == (0x80000000u | MI_DRV_ST_ETH) && entry->mask == 0) {
      eth_any = e;
      break;
    }
  }
  check("Ethernet entry for any type", (uint64_t)(eth_any >= 0), 1);
  if (eth_any < 0) {
    return;
  }
  any_entry(mi_drv_default_edges(), MI_DRV_ST_ETH, 0, MI_DRV_INST_ETH, MI_CLASS_OTHER, 14);
  any_entry(eth_any, MI_DRV_ST_ETH, MI_DRV_ST_SHIM, MI_DRV_INST_ETH, MI_CLASS_OTHER, 14);
  mi_model->bank[1].pg[eth_any].key  = 0x88B50000u;
  mi_model->bank[1].pg[eth_any].mask = 0xFFFF0000u;

  len = hex_bytes("02000000000102000000000288b51003123410000405f0000042", bytes);
  for (e = len; e < (int)sizeof(bytes); e++) {
    bytes[e] = (uint8_t)e;
  }

  /* complete at its slot: the received length passes the MTU */
  frame_start();
  frame_bytes(bytes, 200);
  mi_model_frame(&frame_in, &frame_out);
  check("known length header-path length", (uint64_t)frame_out.hdr_len, 200);
  check("known length inserted", (uint64_t)frame_out.len, 216);
  check("known length shim", mi_be32(&frame_out.bytes[14]), 0x10071234u);

  /* past two beats the length is unknown: M, no insertion */
  frame_start();
  frame_bytes(bytes, 600);
  mi_model_frame(&frame_in, &frame_out);
  check("unknown length header-path length", (uint64_t)frame_out.hdr_len, 0);
  check("unknown length not inserted", (uint64_t)frame_out.len, 600);
  check("unknown length M bit", mi_be32(&frame_out.bytes[18]), 0x11000405u);
  check("unknown length MTU_EXCEEDED", reg(MI_REG_COUNTERS + 4u * MI_CNT_MTU_EXCEEDED), 1);
  check("unknown length INSERTED", reg(MI_REG_COUNTERS + 4u * MI_CNT_INSERTED), 1);
}

/* Shim behind TCP, found by the DSCP of the IPv4 header */
static void test_dscp(void)
{
  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);
  frame_start();
  frame_hex("020000000001020000000002080045b8004000034000400625fb0a0000010a000002"
            "1f9000500102030405060708501820006a760000100300b81000010580000042"
            "303132333435363738393a3b");
  mi_model_frame(&frame_in, &frame_out);
  check_bytes("TCP frame", frame_out.bytes, frame_out.len,
              "020000000001020000000002080045b8004400034000400625f70a0000010a000002"
              "1f900050010203040506070850182000260c0000100400b8100001048000004211"
              "223344303132333435363738393a3b");

  /* another DSCP: no shim, no edit */
  frame_in.data[15] = 0x00;
  mi_model_frame(&frame_in, &frame_out);
  check("TCP without DSCP length", (uint64_t)frame_out.len, 78);
}

/* ========================================================================= */
/* Twelve-header stack                                                       */
/* ========================================================================= */

/* One header instance expected after a parse */
typedef struct {
  int instance;
  int offset;
  int hclass;
} header_t;

static void check_headers(const char *name, const mi_parse_t *parse, const header_t *headers,
                          int count)
{
  char what[64];
  int  i;

  for (i = 0; i < count; i++) {
    snprintf(what, sizeof(what), "%s instance %d", name, headers[i].instance);
    check(what, (uint64_t)parse->hdr_valid[headers[i].instance], 1);
    check(what, (uint64_t)parse->hdr_off[headers[i].instance], (uint64_t)headers[i].offset);
    check(what, (uint64_t)parse->hdr_class[headers[i].instance], (uint64_t)headers[i].hclass);
  }
}

static void test_stack12(void)
{
  static const header_t headers[] = {
      {MI_DRV_INST_ETH, 0, MI_CLASS_OTHER},   {MI_DRV_INST_VLAN1, 14, MI_CLASS_OTHER},
      {MI_DRV_INST_VLAN2, 18, MI_CLASS_OTHER}, {MI_DRV_INST_IP, 22, MI_CLASS_IPV6},
      {MI_DRV_INST_EXT1, 62, MI_CLASS_OTHER},  {MI_DRV_INST_EXT2, 70, MI_CLASS_OTHER},
      {MI_DRV_INST_L4, 86, MI_CLASS_UDP},      {MI_DRV_INST_IETH, 110, MI_CLASS_OTHER},
      {MI_DRV_INST_IIP, 124, MI_CLASS_IPV4},   {MI_DRV_INST_IL4, 144, MI_CLASS_UDP},
      {MI_DRV_INST_SHIM, 152, MI_CLASS_SHIM},  {MI_DRV_INST_TEL, 156, MI_CLASS_TEL},
  };
  static const char *stack =
      "02000000000102000000000281000064810000c886dd600000000076004020010db8"
      "00000000000000000000000120010db80000000000000000000000023c0001040000"
      "00001101010c000000000000000000000000303917c1005ea74b0200655800012300"
      "01020301deadbeef020000000003020000000004080045000038000200004011f75f"
      "c0a80101c0a80102111113880024a5751003123410000204c0000042b0b1b2b3b4b5"
      "b6b7b8b9babbbcbdbebf";
  static mi_parse_t parse;
  uint8_t           window[MI_WINDOW];
  int               len;

  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);

  memset(window, 0, sizeof(window));
  len = hex_bytes(stack, window);
  mi_parse(window, 1, len, &parse);
  check("stack length", (uint64_t)len, 180);
  check("stack truncated", (uint64_t)parse.truncated, 0);
  check("stack parse error", (uint64_t)parse.parse_err, 0);
  check("stack final state", (uint64_t)parse.final_state, 0);
  check("stack telemetry", (uint64_t)parse.tel_found, 1);
  check_headers("stack", &parse, headers, (int)(sizeof(headers) / sizeof(headers[0])));
  check("inner IP word 0 container", parse.cont[MI_DRV_C_IIP], 0x45000038u);
  check("shim container", parse.cont[MI_DRV_C_SHIM], 0x10031234u);
  check("Ethernet type container", parse.cont[MI_DRV_C_ETH + 3], 0x81000000u);

  frame_start();
  frame_hex(stack);
  mi_model_frame(&frame_in, &frame_out);
  check("stack inserted words", (uint64_t)frame_out.inserted_words, 2);
  check_bytes("stack frame", frame_out.bytes, frame_out.len,
              "02000000000102000000000281000064810000c886dd60000000007e004020010db8"
              "00000000000000000000000120010db80000000000000000000000023c0001040000"
              "00001101010c000000000000000000000000303917c10066a7430200655800012300"
              "01020301deadbeef020000000003020000000004080045000040000200004011f757"
              "c0a80101c0a8010211111388002c5ff71005123410000203c0000042112233440102"
              "0005b0b1b2b3b4b5b6b7b8b9babbbcbdbebf");
}

/* ========================================================================= */
/* Reduced parse program                                                     */
/* ========================================================================= */

static void test_reduced_program(void)
{
  static const header_t headers[] = {
      {MI_DRV_INST_ETH, 0, MI_CLASS_OTHER},     {MI_DRV_INST_IP, 14, MI_CLASS_IPV4},
      {MI_DRV_INST_L4, 34, MI_CLASS_UDP},       {MI_DRV_RINST_SHIM, 42, MI_CLASS_SHIM},
      {MI_DRV_RINST_TEL, 46, MI_CLASS_TEL},
  };
  static mi_parse_t parse;
  static uint8_t    window[MI_WINDOW];
  int               entries = 0;
  int               len;
  int               i;

  mi_model_reset();
  mi_drv_reduced_parse(&bus, 1, SHIM_PORT, 0x2E, 0x3F);
  mi_drv_bank_switch(&bus);
  set(MI_REG_NODE_ID, 0x11223344u);
  for (i = 0; i < MI_PG_ENTRIES; i++) {
    uint32_t next = mi_model->bank[1].pg[i].next;

    if ((mi_model->bank[1].pg[i].keyx >> 31) & 1u) {
      entries++;
      check("reduced entry within 16", (uint64_t)(i < 16), 1);
      check("reduced instance within 8", (uint64_t)(((next >> 24) & 0xFu) < 8), 1);
    }
  }
  check("reduced program entries", (uint64_t)entries, 15);
  for (i = 16; i < MI_CONTS; i++) {
    check("reduced container map within 16", mi_model->bank[1].cmap[i], 0);
  }

  /* IPv4, UDP and the telemetry block in five steps */
  memset(window, 0, sizeof(window));
  len = hex_bytes(frame_bitmap12, window);
  mi_parse(window, 1, len, &parse);
  check("reduced steps", (uint64_t)parse.steps, 5);
  check("reduced final state", (uint64_t)parse.final_state, 0);
  check("reduced telemetry", (uint64_t)parse.tel_found, 1);
  check_headers("reduced", &parse, headers, (int)(sizeof(headers) / sizeof(headers[0])));
  check("reduced UDP ports container", parse.cont[MI_DRV_RC_L4], 0x04D21388u);
  check("reduced IP word 4 container", parse.cont[MI_DRV_C_IP + 4], 0x0A000002u);

  /* the shim behind TCP gets the edits of the default program */
  frame_start();
  frame_hex("020000000001020000000002080045b8004000034000400625fb0a0000010a000002"
            "1f9000500102030405060708501820006a760000100300b81000010580000042"
            "303132333435363738393a3b");
  mi_model_frame(&frame_in, &frame_out);
  check_bytes("reduced TCP frame", frame_out.bytes, frame_out.len,
              "020000000001020000000002080045b8004400034000400625f70a0000010a000002"
              "1f900050010203040506070850182000260c0000100400b8100001048000004211"
              "223344303132333435363738393a3b");

  /* a VLAN tag ends the parse after Ethernet, so the shim is not found */
  memset(window, 0, sizeof(window));
  len = hex_bytes("02000000000102000000000281000064"
                  "08004500003200010000401166b80a0000010a000002"
                  "04d21388001e5dda1003123410000c05ffc00042a0a1a2a3a4a5a6a7a8a9",
                  window);
  mi_parse(window, 1, len, &parse);
  check("reduced VLAN steps", (uint64_t)parse.steps, 1);
  check("reduced VLAN final state", (uint64_t)parse.final_state, 0);
  check("reduced VLAN telemetry", (uint64_t)parse.tel_found, 0);
  check("reduced VLAN Ethernet", (uint64_t)parse.hdr_valid[MI_DRV_INST_ETH], 1);
}

/* ========================================================================= */
/* Receive rules                                                             */
/* ========================================================================= */

static void test_receive(void)
{
  static uint8_t bytes[400];
  int            i;

  default_program();
  for (i = 0; i < (int)sizeof(bytes); i++) {
    bytes[i] = (uint8_t)i;
  }

  /* one beat with keep all zero */
  frame_start();
  frame_in.nbeats = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("empty frame discarded", (uint64_t)frame_out.discarded, 1);
  check("RX_RUNT after empty", reg(MI_REG_COUNTERS + 4u * MI_CNT_RX_RUNT), 1);
  check("RX_FRAMES after empty", reg(MI_REG_COUNTERS + 4u * MI_CNT_RX_FRAMES), 0);

  /* runt of 59 bytes is a bypass */
  frame_start();
  frame_bytes(bytes, 59);
  mi_model_frame(&frame_in, &frame_out);
  check("runt err", (uint64_t)frame_out.err, 1);
  check("runt bypass", (uint64_t)frame_out.bypass, 1);
  check("runt length", (uint64_t)frame_out.len, 59);

  /* second beat with keep zero ends the frame at beat 0 */
  frame_start();
  frame_bytes(bytes, 128);
  frame_in.nbeats = 2;
  mi_model_frame(&frame_in, &frame_out);
  check("zero last beat length", (uint64_t)frame_out.len, 128);
  check("zero last beat err", (uint64_t)frame_out.err, 1);
  check("zero last beat bypass", (uint64_t)frame_out.bypass, 1);

  /* three beats with a hole in the last: a late error */
  frame_start();
  frame_bytes(bytes, 300);
  frame_in.keep[32] = 0xFE;
  mi_model_frame(&frame_in, &frame_out);
  check("late keep length", (uint64_t)frame_out.len, 299);
  check("late keep err", (uint64_t)frame_out.err, 1);
  check("late keep bypass", (uint64_t)frame_out.bypass, 0);

  /* giant past 256 bytes is late */
  set(MI_REG_GIANT_LIMIT, 299);
  frame_start();
  frame_bytes(bytes, 300);
  mi_model_frame(&frame_in, &frame_out);
  check("late giant err", (uint64_t)frame_out.err, 1);
  check("late giant bypass", (uint64_t)frame_out.bypass, 0);

  /* giant within two beats is early */
  set(MI_REG_GIANT_LIMIT, 199);
  frame_start();
  frame_bytes(bytes, 200);
  mi_model_frame(&frame_in, &frame_out);
  check("early giant bypass", (uint64_t)frame_out.bypass, 1);
  set(MI_REG_GIANT_LIMIT, 9216);

  /* aborts: early after one beat, late after two */
  frame_start();
  frame_bytes(bytes, 128);
  frame_in.aborted = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("one-beat abort bypass", (uint64_t)frame_out.bypass, 1);
  check("one-beat abort err", (uint64_t)frame_out.err, 1);
  frame_start();
  frame_bytes(bytes, 256);
  frame_in.aborted = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("two-beat abort bypass", (uint64_t)frame_out.bypass, 0);
  check("two-beat abort err", (uint64_t)frame_out.err, 1);
  check("RX_SOF_ABORT", reg(MI_REG_COUNTERS + 4u * MI_CNT_RX_SOF_ABORT), 2);

  /* sideband error */
  frame_start();
  frame_bytes(bytes, 300);
  frame_in.sb.sb_err = 1;
  mi_model_frame(&frame_in, &frame_out);
  check("sideband bypass", (uint64_t)frame_out.bypass, 1);
  check("RX_SB_ERR", reg(MI_REG_COUNTERS + 4u * MI_CNT_RX_SB_ERR), 1);
  check("IRQ receive error", reg(MI_REG_IRQ_STATUS) & MI_IRQ_RX_ERR, MI_IRQ_RX_ERR);

  /* frame ending inside its UDP header is truncated and unmodified */
  set(MI_REG_RUNT_LIMIT, 16);
  frame_start();
  frame_hex("02000000000102000000000208004500003200010000401166b80a0000010a000002"
            "04d2138800");
  mi_model_frame(&frame_in, &frame_out);
  check("truncated flag", (uint64_t)frame_out.truncated, 1);
  check("truncated err", (uint64_t)frame_out.err, 0);
  check("TRUNCATED", reg(MI_REG_COUNTERS + 4u * MI_CNT_TRUNCATED), 1);
}

/* ========================================================================= */
/* Registers and tables                                                      */
/* ========================================================================= */

static void test_registers(void)
{
  uint32_t data;
  int      k;

  mi_model_reset();
  check("ID", reg(MI_REG_ID), 0x4D494E54u);
  check("VERSION", reg(MI_REG_VERSION), 0x00010000u);
  check("SCRUB_INTERVAL reset", reg(MI_REG_SCRUB_INTERVAL), 0x1000u);
  check("RUNT_LIMIT reset", reg(MI_REG_RUNT_LIMIT), 60);
  check("GIANT_LIMIT reset", reg(MI_REG_GIANT_LIMIT), 9216);
  check("UTIL_INTERVAL reset", reg(MI_REG_UTIL_INTERVAL), 0x10000u);
  check("TMD_USER_CONT reset", reg(MI_REG_TMD_USER_CONT), 0x3F);
  check("MTU7 reset", reg(MI_REG_MTU + 28u), 9216);

  /* access rules */
  check("partial strobe", (uint64_t)mi_model_reg_write(MI_REG_NODE_ID, 1, 0x3), 2);
  check("partial strobe no effect", reg(MI_REG_NODE_ID), 0);
  check("unmapped write", (uint64_t)mi_model_reg_write(0x041C, 1, 0xF), 2);
  data = 0xFFFFFFFFu;
  check("unmapped read", (uint64_t)mi_model_reg_read(0x041C, &data), 2);
  check("unmapped read data", data, 0);
  check("RO write okay", (uint64_t)mi_model_reg_write(MI_REG_ID, 0, 0xF), 0);
  check("RO write ignored", reg(MI_REG_ID), 0x4D494E54u);
  set(MI_REG_RUNT_LIMIT, 0xFFFFFFFFu);
  check("field mask", reg(MI_REG_RUNT_LIMIT), 0x3FFF);

  /* parse banks */
  check("active bank write", (uint64_t)mi_model_reg_write(0x2000, 1, 0xF), 2);
  check("inactive bank write", (uint64_t)mi_model_reg_write(0x3000, 5, 0xF), 0);
  check("inactive bank read", reg(0x3000), 5);
  check("entry pad reads zero", reg(0x3018), 0);
  set(MI_REG_BANK_SWITCH, 1);
  check("STATUS bank", reg(MI_REG_STATUS), 0x2);
  check("old bank now writable", (uint64_t)mi_model_reg_write(0x2000, 1, 0xF), 0);
  check("new bank refused", (uint64_t)mi_model_reg_write(0x3000, 1, 0xF), 2);

  /* W1C */
  mi_model->irq_status = 0x3C;
  set(MI_REG_IRQ_STATUS, 0x0C);
  check("IRQ W1C", reg(MI_REG_IRQ_STATUS), 0x30);
  check("irq disabled", (uint64_t)mi_model_irq(), 0);
  set(MI_REG_IRQ_ENABLE, 0x10);
  check("irq enabled", (uint64_t)mi_model_irq(), 1);

  /* indirect table access */
  for (k = 0; k < 9; k++) {
    set(MI_REG_TBL_WDATA + 4u * (uint32_t)k, 0x01010101u * (uint32_t)(k + 1));
  }
  set(MI_REG_TBL_INDEX, (1u << 16) | (300u << 7) | 4u);
  set(MI_REG_TBL_CMD, 0x0301);
  check("TBL_STATUS write", reg(MI_REG_TBL_STATUS), 0x2);
  set(MI_REG_TBL_CMD, 0x0300);
  check("TBL_RDATA key", reg(MI_REG_TBL_RDATA), 0x01010101u);
  check("TBL_RDATA data", reg(MI_REG_TBL_RDATA + 28u), 0x08080808u);
  check("TBL_RDATA word 8", reg(MI_REG_TBL_RDATA + 32u), 0x00000009u);
  set(MI_REG_TBL_INDEX, 5);
  set(MI_REG_TBL_CMD, 0x0300);
  check("bad way", reg(MI_REG_TBL_STATUS), 0x12);
  set(MI_REG_TBL_WDATA, 0xDEADBEEFu);
  for (k = 3; k < 7; k++) {
    set(MI_REG_TBL_INDEX, (1u << 16) | (300u << 7) | (1u << k) | 4u);
    set(MI_REG_TBL_CMD, 0x0301);
    check("index bits 6:3 refused", reg(MI_REG_TBL_STATUS), 0x12);
  }
  set(MI_REG_TBL_INDEX, (1u << 16) | (300u << 7) | 4u);
  set(MI_REG_TBL_CMD, 0x0300);
  check("entry kept", reg(MI_REG_TBL_RDATA), 0x01010101u);
  set(MI_REG_TBL_WDATA, 0x01010101u);
  set(MI_REG_TBL_INDEX, 5);
  set(MI_REG_TBL_CMD, 0x0700);
  check("bad stage", reg(MI_REG_TBL_STATUS), 0x12);
  set(MI_REG_TBL_CMD, 0x0070);
  check("bad table", reg(MI_REG_TBL_STATUS), 0x12);

  /* exact-match index bits 6:3 must be zero, and a refused command
   * leaves the entry and TBL_RDATA alone */
  set(MI_REG_TBL_WDATA, 0xBAD0BAD0u);
  set(MI_REG_TBL_INDEX, (1u << 16) | (300u << 7) | 0x08u | 4u);
  set(MI_REG_TBL_CMD, 0x0301);
  check("index bit 3 write", reg(MI_REG_TBL_STATUS), 0x12);
  set(MI_REG_TBL_INDEX, (1u << 16) | (300u << 7) | 0x40u | 4u);
  set(MI_REG_TBL_CMD, 0x0300);
  check("index bit 6 read", reg(MI_REG_TBL_STATUS), 0x12);
  check("TBL_RDATA after refused read", reg(MI_REG_TBL_RDATA), 0x01010101u);
  set(MI_REG_TBL_CMD, 0x0302);
  check("operation 2", reg(MI_REG_TBL_STATUS), 0x12);
  set(MI_REG_TBL_INDEX, (1u << 16) | (300u << 7) | 4u);
  set(MI_REG_TBL_CMD, 0x0300);
  check("entry kept", reg(MI_REG_TBL_RDATA), 0x01010101u);
  check("TBL_STATUS after a good read", reg(MI_REG_TBL_STATUS), 0x2);
  set(MI_REG_TBL_WDATA, 0x01010101u);
  set(MI_REG_TBL_WDATA + 8u, 0x1Fu);
  set(MI_REG_TBL_INDEX, 3);
  set(MI_REG_TBL_CMD, 0x0061);
  set(MI_REG_TBL_CMD, 0x0060);
  check("hysteresis word 2", reg(MI_REG_TBL_RDATA + 8u), 0x1F);
  check("hysteresis high", reg(MI_REG_TBL_RDATA), 0x01010101u);

  /* counters clear */
  mi_model->counter[MI_CNT_TX_FRAMES] = 7;
  mi_model->stage[2].tcm_miss         = 3;
  set(MI_REG_COUNTER_CLEAR, 1);
  check("counter clear", reg(MI_REG_COUNTERS + 4u * MI_CNT_TX_FRAMES), 0);
  check("stage counter clear", reg(MI_REG_STAGE_COUNTERS + 32u + 12u), 0);
}

/* ========================================================================= */
/* Stages                                                                    */
/* ========================================================================= */

static void test_stage(void)
{
  static const uint8_t  em_sel[4]   = {MI_DRV_C_IP + 3, MI_DRV_C_IP + 4, 0, 0};
  static const uint32_t em_mask[4]  = {0, 0, 0xFFFFFFFFu, 0xFFFFFFFFu};
  static const uint8_t  tcm_sel[4]  = {MI_MD_QID, 0, 0, 0};
  static const uint32_t tcm_mask[4] = {0, 0, 0, 0xFFFFFFFFu};
  static const uint32_t key[4]      = {0, 0, 0x0A000002u, 0x0A000001u};
  static const uint32_t data[4]     = {0x100, 0x200, 0x300, 0x400};
  static const uint32_t none[4]     = {0, 0, 0, 0};
  static const uint32_t value[4]    = {0, 0, 0, 7};
  uint32_t              ops[16];
  int                   round;

  default_program();
  set(MI_REG_TMD_USER_CONT, MI_DRV_C_FREE);
  mi_drv_stage_enable(&bus, 0, 1);
  mi_drv_stage_keys(&bus, 0, em_sel, em_mask, tcm_sel, tcm_mask);
  mi_drv_stage_default(&bus, 0, 2, none);
  check("EM insert", (uint64_t)mi_drv_em_insert(&bus, 0, key, 1, data), 0);
  mi_drv_tcam(&bus, 0, 0, value, tcm_mask, 1, 3, data);

  /* program 1: free = data1 + imm 5, free+1 = data0 - 1, higher op wins
   * on free+2, and the SAL counts into free+3 */
  memset(ops, 0, sizeof(ops));
  ops[0] = mi_drv_op(3, MI_DRV_C_FREE, mi_drv_opnd(1, 1), mi_drv_opnd(2, 5), 1);
  ops[1] = mi_drv_op(4, MI_DRV_C_FREE + 1, mi_drv_opnd(1, 0), mi_drv_opnd(2, 1), 0);
  ops[2] = mi_drv_op(1, MI_DRV_C_FREE + 2, 0, mi_drv_opnd(2, 10), 0);
  ops[3] = mi_drv_op(1, MI_DRV_C_FREE + 2, 0, mi_drv_opnd(2, 11), 0);
  ops[4] = mi_drv_op(1, MI_DRV_C_FREE + 4, 0, mi_drv_opnd(2, 12), 2);
  mi_drv_program(&bus, 0, 1, ops, 1, 0);
  mi_drv_stage_sal_ctrl(&bus, 0, MI_MD_QID, MI_DRV_C_FREE + 3, 1, 0, 1);
  mi_drv_stage_sal_instr(&bus, 0, 0, mi_drv_sal_instr(mi_drv_opnd(2, 2), 3, mi_drv_opnd(2, 1), 2, 0,
                                                      mi_drv_opnd(2, 1), 2, 2, 1));

  /* program 2 (miss): copy the shim into the User container */
  memset(ops, 0, sizeof(ops));
  ops[0] = mi_drv_op(2, MI_DRV_C_FREE, mi_drv_opnd(0, MI_DRV_C_SHIM), 0, 2);
  mi_drv_program(&bus, 0, 2, ops, 0, 0);

  /* Three frames on one register: lo counts up to 2 and then stays,
   * hi counts every frame, and the output is the new lo. */
  for (round = 0; round < 3; round++) {
    frame_start();
    frame_hex(frame_bitmap12);
    frame_in.data[48] = 0x01;
    frame_in.data[50] = 0x00;
    frame_in.data[51] = 0x40;
    mi_model_frame(&frame_in, &frame_out);
    check("stage user word", mi_be32(&frame_out.bytes[54]), 0x205);
  }
  check("SAL register", mi_model->stage[0].sal[7], 0x0000000300000002ull);
  check("EM_HIT", reg(MI_REG_STAGE_COUNTERS), 3);
  check("TCM_HIT", reg(MI_REG_STAGE_COUNTERS + 8u), 3);

  /* miss on both tables: default program 2 copies the shim */
  frame_start();
  frame_hex(frame_bitmap12);
  frame_in.data[48] = 0x01;
  frame_in.data[50] = 0x00;
  frame_in.data[51] = 0x40;
  frame_in.data[33] = 0x09;
  frame_in.data[25] = (uint8_t)(frame_in.data[25] - 7);
  frame_in.sb.qid   = 8;
  mi_model_frame(&frame_in, &frame_out);
  check("default action user word", mi_be32(&frame_out.bytes[54]), 0x10031234u);
  check("EM_MISS", reg(MI_REG_STAGE_COUNTERS + 4u), 1);
  check("TCM_MISS", reg(MI_REG_STAGE_COUNTERS + 12u), 1);
}

/* ========================================================================= */
/* Exact-match rows with errors in two ways                                  */
/* ========================================================================= */

/* The key of test_stage and a copy with other action data in a second way
 * of its row. A hit on the original gives user word 0x205, on the copy
 * 0x705. */
static const uint32_t em_row_key[4] = {0, 0, 0x0A000002u, 0x0A000001u};

static void em_row_write(uint32_t index, uint32_t data1)
{
  uint32_t words[9] = {0, 0, 0x0A000002u, 0x0A000001u, 0x100, 0, 0x300, 0x400, 0x80000001u};

  words[5] = data1;
  mi_drv_table_write(&bus, MI_DRV_TBL_EM, 0, index, words, 9);
}

static uint32_t em_row_frame(void)
{
  frame_start();
  frame_hex(frame_bitmap12);
  frame_in.data[48] = 0x01;
  frame_in.data[50] = 0x00;
  frame_in.data[51] = 0x40;
  mi_model_frame(&frame_in, &frame_out);
  return mi_be32(&frame_out.bytes[54]);
}

static void em_row_clear_logs(void)
{
  set(MI_REG_COUNTER_CLEAR, 1);
  set(MI_REG_IRQ_STATUS, 0x3Fu);
  set(MI_REG_ECC_UNCORR, 0x7FFFFFFFu);
}

/* Runs after test_stage. One lookup is one event per bank: each count
 * rises by one at most, and the log shows the first uncorrectable way, or
 * else the first corrected one. A table read logs its own way alone. */
static void test_em_row(void)
{
  int      index = mi_model_em_locate(0, em_row_key);
  uint32_t base;
  uint32_t way;
  uint32_t copy;
  uint32_t low;
  uint32_t high;
  uint32_t low_word;
  uint32_t high_word;
  uint32_t clean;
  uint32_t log;
  int      ram;

  check("stage 0 holds the key", (uint64_t)(index >= 0), 1);
  if (index < 0) {
    return;
  }
  base      = (uint32_t)index & ~7u;
  way       = (uint32_t)index & 7u;
  copy      = way == 0 ? 3u : way - 1u;
  low       = way < copy ? way : copy;
  high      = way < copy ? copy : way;
  low_word  = low == way ? 0x205u : 0x705u;
  high_word = high == way ? 0x205u : 0x705u;
  ram       = MI_RAM_EM(0, index >> 16);
  log       = MI_REG_ECC_LOG + 16u * (uint32_t)ram;
  em_row_write(base | copy, 0x700);
  em_row_clear_logs();
  check("two copies, lower way hits", em_row_frame(), low_word);

  /* single and single: two lookups, one corrected count each */
  mi_model_ecc_inject(ram, (base & 0xFFFFu) | low, 1, 0x011u, 0);
  mi_model_ecc_inject(ram, (base & 0xFFFFu) | high, 1, 0x022u, 0);
  check("single, single: lower way hits", em_row_frame(), low_word);
  check("single, single: second lookup", em_row_frame(), low_word);
  check("single, single: corrected count", reg(log), 2);
  check("single, single: uncorrected count", reg(log + 4u), 0);
  check("single, single: address of the lower way", reg(log + 8u), (base & 0xFFFFu) | low);
  check("single, single: info", reg(log + 12u), 0x011u);
  check("single, single: interrupts", reg(MI_REG_IRQ_STATUS) & 0x3u, MI_IRQ_ECC_CORR);
  check("single, single: lookup writes nothing back", (uint64_t)mi_model_ecc_faults(), 2);

  /* single below a double: the corrected lower way hits, the log shows
   * the uncorrectable one */
  em_row_write(base | high, high == way ? 0x200u : 0x700u);
  mi_model_ecc_inject(ram, (base & 0xFFFFu) | high, 2, 0x133u, 0);
  em_row_clear_logs();
  check("single, double: lower way hits", em_row_frame(), low_word);
  check("single, double: corrected count", reg(log), 1);
  check("single, double: uncorrected count", reg(log + 4u), 1);
  check("single, double: address of the double", reg(log + 8u), (base & 0xFFFFu) | high);
  check("single, double: info", reg(log + 12u), 0x10133u);
  check("single, double: ECC_UNCORR", reg(MI_REG_ECC_UNCORR), 1u << ram);
  check("single, double: interrupts", reg(MI_REG_IRQ_STATUS) & 0x3u, 0x3u);
  check("single, double: EM_HIT", reg(MI_REG_STAGE_COUNTERS), 1);

  /* double below a single: the lower way is dropped, the corrected upper
   * way hits */
  em_row_write(base | low, low == way ? 0x200u : 0x700u);
  em_row_write(base | high, high == way ? 0x200u : 0x700u);
  mi_model_ecc_inject(ram, (base & 0xFFFFu) | low, 2, 0x144u, 0);
  mi_model_ecc_inject(ram, (base & 0xFFFFu) | high, 1, 0x055u, 0);
  em_row_clear_logs();
  check("double, single: upper way hits", em_row_frame(), high_word);
  check("double, single: corrected count", reg(log), 1);
  check("double, single: uncorrected count", reg(log + 4u), 1);
  check("double, single: address of the double", reg(log + 8u), (base & 0xFFFFu) | low);
  check("double, single: info", reg(log + 12u), 0x10144u);

  /* double and double: a miss, one uncorrected count */
  em_row_write(base | high, high == way ? 0x200u : 0x700u);
  mi_model_ecc_inject(ram, (base & 0xFFFFu) | high, 2, 0x166u, 0);
  em_row_clear_logs();
  em_row_frame();
  check("double, double: EM_MISS", reg(MI_REG_STAGE_COUNTERS + 4u), 1);
  check("double, double: EM_HIT", reg(MI_REG_STAGE_COUNTERS), 0);
  check("double, double: corrected count", reg(log), 0);
  check("double, double: uncorrected count", reg(log + 4u), 1);
  check("double, double: address of the lower way", reg(log + 8u), (base & 0xFFFFu) | low);
  check("double, double: info", reg(log + 12u), 0x10144u);

  /* table reads name one way each */
  set(MI_REG_TBL_INDEX, base | high);
  set(MI_REG_TBL_CMD, 0x00u);
  check("read of the upper way status", reg(MI_REG_TBL_STATUS), 0x0Au);
  check("read of the upper way count", reg(log + 4u), 2);
  check("read of the upper way address", reg(log + 8u), (base & 0xFFFFu) | high);
  check("read of the upper way info", reg(log + 12u), 0x10166u);
  for (clean = 0; clean == low || clean == high; clean++) {
  }
  set(MI_REG_TBL_INDEX, base | clean);
  set(MI_REG_TBL_CMD, 0x00u);
  check("read of a clean way status", reg(MI_REG_TBL_STATUS), 0x02u);
  check("read of a clean way logs nothing", reg(log) + reg(log + 4u), 2);

  /* rewritten clean, the copy removed */
  em_row_write(base | way, 0x200u);
  mi_drv_table_write(&bus, MI_DRV_TBL_EM, 0, base | copy, (const uint32_t[9]){0}, 9);
  check("row clean again", (uint64_t)mi_model_ecc_faults(), 0);
  check("original hits again", em_row_frame(), 0x205u);
}

/* ========================================================================= */
/* Cuckoo insert                                                             */
/* ========================================================================= */

static uint32_t random_state = 12345u;

static uint32_t next_random(void)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static void test_cuckoo(void)
{
  static uint32_t keys[4096][4];
  int             failed = 0;
  int             missing = 0;
  int             i;
  int             k;

  mi_model_reset();
  mi_drv_em_clear();
  for (i = 0; i < 4096; i++) {
    uint32_t data[4] = {(uint32_t)i, 0, 0, 0};

    for (k = 0; k < 4; k++) {
      keys[i][k] = next_random();
    }
    if (mi_drv_em_insert(&bus, 3, keys[i], i & 31, data) < 0) {
      failed++;
    }
  }
  check("cuckoo inserts failed", (uint64_t)failed, 0);
  check("cuckoo count", (uint64_t)mi_drv_em_count(3), 4096);

  /* every key in exactly one of its rows, with its own data */
  for (i = 0; i < 4096; i++) {
    int found = 0;
    int b;
    int w;

    for (b = 0; b < 2; b++) {
      uint32_t row = mi_crc32_key(b ? MI_EM_POLY1 : MI_EM_POLY0, keys[i]) & 511u;

      for (w = 0; w < 5; w++) {
        const mi_em_entry_t *e = &mi_model->stage[3].em[b][row][w];

        if (e->valid && memcmp(e->key, keys[i], sizeof(e->key)) == 0 && e->data[0] == (uint32_t)i) {
          found++;
        }
      }
    }
    if (found != 1) {
      missing++;
    }
  }
  check("cuckoo keys not found once", (uint64_t)missing, 0);
  check("cuckoo delete", (uint64_t)mi_drv_em_delete(&bus, 3, keys[0]), 0);
  check("cuckoo count after delete", (uint64_t)mi_drv_em_count(3), 4095);
}

/* ========================================================================= */
/* Flow watch and reports                                                    */
/* ========================================================================= */

static void test_report(void)
{
  static const uint32_t templ[11] = {0x02000000u, 0x00AA0200u, 0x000000BBu, 0x08004500u,
                                     0x12340000u, 0x40004011u, 0xEEEE0A00u, 0x00010A00u,
                                     0x0063C350u, 0x17D45555u, 0xABCDFFFFu};
  static const uint32_t data[4]   = {0x00000B00u, 0x00000900u, 0, 0};
  uint32_t              ops[16];
  uint32_t              i;

  default_program();
  set(MI_REG_NODE_ID, 0x11223344u);
  set(MI_REG_CTRL, MI_CTRL_FW | MI_CTRL_RPT);
  set(MI_REG_REPORT_BITMAP, 0x8000);
  set(MI_REG_FW_LAT_SHIFT, 8);
  set(MI_REG_FW_HASH_SEL, 0x80000000u | (MI_DRV_C_IP + 3));
  set(MI_REG_FW_HASH_SEL + 4u, 0x80000000u | (MI_DRV_C_IP + 4));
  for (i = 0; i < 11; i++) {
    set(MI_REG_RPT_BASE + 0x40u + 4u * i, templ[i]);
  }

  /* default program: two CTRL operations, the second sets flow watch
   * enable and collector 1 and wins */
  memset(ops, 0, sizeof(ops));
  ops[0] = mi_drv_op(9, 0, mi_drv_opnd(2, 4), mi_drv_opnd(2, 4), 0);
  ops[1] = mi_drv_op(9, 0, mi_drv_opnd(1, 0), mi_drv_opnd(1, 1), 0);
  mi_drv_program(&bus, 0, 0, ops, 0, 0);
  mi_drv_stage_default(&bus, 0, 0, data);
  mi_drv_stage_enable(&bus, 0, 1);

  /* UDP to port 5001, so no telemetry block and REPORT_BITMAP applies */
  frame_start();
  frame_hex("02000000000102000000000208004500003200010000401166b80a0000010a000002"
            "04d21389001e5dd91003123410000c05ffc00042a0a1a2a3a4a5a6a7a8a9");
  mi_model_frame(&frame_in, &frame_out);
  check("new flow reasons", frame_out.rpt_reasons, 0x04);
  check("report collector", (uint64_t)frame_out.rpt_collector, 1);
  check_bytes("report frame", frame_out.rpt, frame_out.rpt_len,
              "0200000000aa0200000000bb080045000070000040004011261a0a0000010a000063"
              "c35017d4005c00002004104000000000112233440700004011223344020000000001"
              "02000000000208004500003200010000401166b80a0000010a00000204d21389001e"
              "5dd91003123410000c05ffc00042a0a1a2a3a4a5a6a7a8a9");
  check("frame without block unchanged", (uint64_t)frame_out.len, 64);
  check("RPT_SEQ", reg(MI_REG_RPT_BASE + 0x40u + MI_RPT_SEQ), 1);
  check("RPT_SENT", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_SENT), 1);

  /* the same flow again raises nothing */
  mi_model_frame(&frame_in, &frame_out);
  check("known flow", (uint64_t)frame_out.rpt_raised, 0);

  /* latency bucket 0x65 to 0x66 with reports off: dropped and counted */
  set(MI_REG_FW_LAT_DELTA, 1);
  set(MI_REG_CTRL, MI_CTRL_FW);
  frame_in.egress_time += 0x100;
  mi_model_frame(&frame_in, &frame_out);
  check("latency bucket reason", frame_out.rpt_reasons, 0x01);
  check("dropped report", (uint64_t)frame_out.has_report, 0);
  check("RPT_DROP_OFF", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_OFF), 1);
  check("RPT_SEQ after drop", reg(MI_REG_RPT_BASE + 0x40u + MI_RPT_SEQ), 1);

  /* a drop the testbench saw moves the report from sent to its cause */
  mi_model_rpt_dropped(1, 1, 1);
  check("RPT_SENT after FIFO drop", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_SENT), 0);
  check("RPT_DROP_FULL", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_FULL), 1);
  check("RPT_DROP_TOKEN", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_TOKEN), 0);
  check("RPT_SEQ after FIFO drop", reg(MI_REG_RPT_BASE + 0x40u + MI_RPT_SEQ), 0);
  check("report dropped interrupt", reg(MI_REG_IRQ_STATUS) & MI_IRQ_RPT_DROP, MI_IRQ_RPT_DROP);
}

/* Report requests at the report unit: bucket refill and size, the FIFO
 * bounds, reports off, and the state that follows a caller's outcome */
static void test_rpt_request(void)
{
  static mi_frame_out_t out;
  mi_rpt_req_t          req;
  uint32_t              base = MI_REG_RPT_BASE + 2u * MI_REG_RPT_STRIDE;
  int                   i;

  mi_model_reset();
  mi_model_rpt_reset();
  set(MI_REG_CTRL, MI_CTRL_RPT);
  set(MI_REG_NODE_ID, 0x11223344u);
  for (i = 0; i < MI_TEMPLATE_WORDS; i++) {
    set(base + 4u * (uint32_t)i, 0x01020304u * (uint32_t)(i + 1));
  }
  memset(&req, 0, sizeof(req));
  req.collector   = 2;
  req.reasons     = 0x84u;
  req.md_words    = 1;
  req.md[0]       = 0xA0B0C0D0u;
  req.clone_bytes = 3;
  req.clone[0]    = 0x55;
  req.clone[1]    = 0x66;
  req.clone[2]    = 0x77;
  req.qid         = 0x2A;
  req.hdr_len     = 0x123;

  /* 0.01 tokens per ns into a bucket of two, empty after reset */
  mi_model_rpt_write(base + MI_RPT_RATE, 42949673u, 1000, 1000);
  mi_model_rpt_write(base + MI_RPT_BURST, 2u, 1000, 1000);
  check("empty bucket",
        (uint64_t)mi_model_rpt_request(&req, 1000, 1000, 0, -1, &out), MI_RPT_DROP_TOKEN);
  check("full bucket", (uint64_t)mi_model_rpt_request(&req, 1300, 1300, 0, -1, &out), MI_RPT_SENT);
  check("report length", (uint64_t)out.rpt_len, 65);
  check("report collector", (uint64_t)out.rpt_collector, 2);
  check("report word 0", mi_be32(&out.rpt[42]), 0x20841003u);
  check("report sequence", mi_be32(&out.rpt[46]), 0);
  check("report node", mi_be32(&out.rpt[50]), 0x11223344u);
  check("report word 3", mi_be32(&out.rpt[54]), 0x2A000123u);
  check("report metadata", mi_be32(&out.rpt[58]), 0xA0B0C0D0u);
  check("report clone", mi_be32(&out.rpt[61]) & 0xFFFFFFu, 0x556677u);
  check("IPv4 length", mi_be16(&out.rpt[16]), 51);
  check("UDP length", mi_be16(&out.rpt[38]), 31);
  check("IPv4 checksum", mi_cksum_bytes(&out.rpt[14], 20), 0);
  check("second token", (uint64_t)mi_model_rpt_request(&req, 1300, 1300, 0, -1, &out), MI_RPT_SENT);
  check("second sequence", mi_be32(&out.rpt[46]), 1);
  check("0.99 tokens",
        (uint64_t)mi_model_rpt_request(&req, 1399, 1399, 0, -1, &out), MI_RPT_DROP_TOKEN);
  check("one token", (uint64_t)mi_model_rpt_request(&req, 1400, 1400, 0, -1, &out), MI_RPT_SENT);

  /* A full FIFO is taken from the caller past RPT_FIFO_BEATS beats held
   * and forced past the beats the path behind it can hold */
  mi_model_rpt_write(base + MI_RPT_RATE, 0xFFFFFFFFu, 2000, 2000);
  mi_model_rpt_write(base + MI_RPT_BURST, 255u, 2000, 2000);
  check("full below the FIFO beats", (uint64_t)mi_model_rpt_request(&req, 3000, 3000, 1, -1, &out),
        MI_RPT_SENT);
  while (mi_model_rpt_held_beats() < MI_RPT_FIFO) {
    mi_model_rpt_request(&req, 3000, 3000, 0, -1, &out);
  }
  check("full at the FIFO beats", (uint64_t)mi_model_rpt_request(&req, 3000, 3000, 1, -1, &out),
        MI_RPT_DROP_FULL);
  while (mi_model_rpt_held_beats() < MI_RPT_FIFO + MI_RPT_PATH_BEATS) {
    mi_model_rpt_request(&req, 3000, 3000, 0, -1, &out);
  }
  check("FIFO and path full", (uint64_t)mi_model_rpt_request(&req, 3000, 3000, 0, -1, &out),
        MI_RPT_DROP_FULL);
  while (mi_model_rpt_held() > 0) {
    mi_model_rpt_left();
  }

  /* The caller's outcome is applied in place of the model's own */
  check("followed outcome",
        (uint64_t)mi_model_rpt_request(&req, 3000, 3000, 0, MI_RPT_DROP_TOKEN, &out),
        MI_RPT_SENT);
  check("no report when followed", (uint64_t)out.has_report, 0);
  check("RPT_SEQ", reg(base + MI_RPT_SEQ), (uint64_t)(MI_RPT_FIFO + MI_RPT_PATH_BEATS));
  set(MI_REG_CTRL, 0);
  check("reports off",
        (uint64_t)mi_model_rpt_request(&req, 3000, 3000, 0, -1, &out), MI_RPT_DROP_OFF);
  check("RPT_SENT", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_SENT),
        (uint64_t)(MI_RPT_FIFO + MI_RPT_PATH_BEATS));
  check("RPT_DROP_TOKEN", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_TOKEN), 3);
  check("RPT_DROP_FULL", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_FULL), 2);
  check("RPT_DROP_OFF", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_OFF), 1);
}

/* A report of b beats takes b tokens and b FIFO beats, and leaves beat by
 * beat */
static void test_rpt_beats(void)
{
  static mi_frame_out_t out;
  static mi_rpt_req_t   big;
  static mi_rpt_req_t   small;
  uint32_t              base = MI_REG_RPT_BASE + 3u * MI_REG_RPT_STRIDE;
  int                   i;

  mi_model_reset();
  mi_model_rpt_reset();
  set(MI_REG_CTRL, MI_CTRL_RPT);
  check("beats of 128 bytes", (uint64_t)mi_model_rpt_beats(0, 70), 1);
  check("beats of 129 bytes", (uint64_t)mi_model_rpt_beats(0, 71), 2);
  check("beats of the longest export", (uint64_t)mi_model_rpt_beats(12, MI_RPT_CLONE_MAX), 11);

  memset(&big, 0, sizeof(big));
  big.collector   = 3;
  big.reasons     = 0x80u;
  big.md_words    = 12;
  big.clone_bytes = MI_RPT_CLONE_MAX;
  big.qid         = 5;
  big.hdr_len     = 1400;
  for (i = 0; i < MI_RPT_CLONE_MAX; i++) {
    big.clone[i] = (uint8_t)(i * 3);
  }
  memset(&small, 0, sizeof(small));
  small.collector   = 3;
  small.reasons     = 0x01u;
  small.clone_bytes = 10;

  /* half a token per ns: 10.5 tokens do not pay for 11 beats */
  mi_model_rpt_write(base + MI_RPT_RATE, 0x80000000u, 0, 0);
  mi_model_rpt_write(base + MI_RPT_BURST, 11u, 0, 0);
  check("10.5 tokens for 11 beats", (uint64_t)mi_model_rpt_request(&big, 21, 21, 0, -1, &out),
        MI_RPT_DROP_TOKEN);
  check("11 tokens for 11 beats", (uint64_t)mi_model_rpt_request(&big, 22, 22, 0, -1, &out),
        MI_RPT_SENT);
  check("longest report length", (uint64_t)out.rpt_len, 58 + 48 + MI_RPT_CLONE_MAX);
  check("longest report header", mi_be32(&out.rpt[42]), 0x2080C000u | MI_RPT_CLONE_MAX);
  check("longest report clone", (uint64_t)memcmp(&out.rpt[106], big.clone, MI_RPT_CLONE_MAX), 0);
  check("longest report UDP length", mi_be16(&out.rpt[38]), 58 + 48 + MI_RPT_CLONE_MAX - 34);
  check("held beats", (uint64_t)mi_model_rpt_held_beats(), 11);
  check("bucket emptied", (uint64_t)mi_model_rpt_request(&small, 22, 22, 0, -1, &out),
        MI_RPT_DROP_TOKEN);
  check("one token for one beat", (uint64_t)mi_model_rpt_request(&small, 24, 24, 0, -1, &out),
        MI_RPT_SENT);

  /* FIFO beats: sure to fit up to RPT_FIFO_BEATS, the caller's full past
   * it, and never past the path beats behind the FIFO */
  mi_model_rpt_write(base + MI_RPT_RATE, 0xFFFFFFFFu, 24, 24);
  mi_model_rpt_write(base + MI_RPT_BURST, 255u, 24, 24);
  while (mi_model_rpt_held_beats() + 11 <= MI_RPT_FIFO) {
    check("fits below the FIFO beats",
          (uint64_t)mi_model_rpt_request(&big, 1000, 1000, 1, -1, &out),
          MI_RPT_SENT);
  }
  while (mi_model_rpt_held_beats() < MI_RPT_FIFO) {
    mi_model_rpt_request(&small, 1000, 1000, 0, -1, &out);
  }
  check("one beat past the FIFO, full",
        (uint64_t)mi_model_rpt_request(&small, 1000, 1000, 1, -1, &out),
        MI_RPT_DROP_FULL);
  check("eleven beats past the path", (uint64_t)mi_model_rpt_request(&big, 1000, 1000, 0, -1, &out),
        MI_RPT_DROP_FULL);
  for (i = 0; i < MI_RPT_PATH_BEATS; i++) {
    check("one beat past the FIFO, not full",
          (uint64_t)mi_model_rpt_request(&small, 1000, 1000, 0, -1, &out), MI_RPT_SENT);
  }
  check("one beat past the path", (uint64_t)mi_model_rpt_request(&small, 1000, 1000, 0, -1, &out),
        MI_RPT_DROP_FULL);

  /* the oldest report leaves beat by beat */
  for (i = 0; i < 10; i++) {
    mi_model_rpt_beat_left();
  }
  check("beats left of the oldest", (uint64_t)mi_model_rpt_held_beats(),
        (uint64_t)(MI_RPT_FIFO + MI_RPT_PATH_BEATS - 10));
  mi_model_rpt_left();
  check("oldest gone", (uint64_t)mi_model_rpt_held_beats(),
        (uint64_t)(MI_RPT_FIFO + MI_RPT_PATH_BEATS - 11));
  while (mi_model_rpt_held() > 0) {
    mi_model_rpt_left();
  }
  check("all gone", (uint64_t)mi_model_rpt_held_beats(), 0);
  check("RPT_DROP_FULL in beats", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_FULL), 3);
  check("RPT_DROP_TOKEN in beats", reg(MI_REG_COUNTERS + 4u * MI_CNT_RPT_DROP_TOKEN), 2);
  check("report beat model errors", (uint64_t)mi_model_errors(), 0);
}

/* The cap once a cycle: a request adds the gain since the cycle before its
 * own uncapped, uses at most RPT_BURST tokens of it, and the cap follows
 * the take. A rate write leaves the gain of its own cycle uncapped. */
static void test_rpt_cap(void)
{
  static mi_frame_out_t out;
  static mi_rpt_req_t   one;
  static mi_rpt_req_t   two;
  uint32_t              base = MI_REG_RPT_BASE + 1u * MI_REG_RPT_STRIDE;

  mi_model_reset();
  mi_model_rpt_reset();
  set(MI_REG_CTRL, MI_CTRL_RPT);
  memset(&one, 0, sizeof(one));
  one.collector   = 1;
  one.clone_bytes = 10;
  memset(&two, 0, sizeof(two));
  two.collector   = 1;
  two.md_words    = 12;
  two.clone_bytes = 128;
  check("two-beat report", (uint64_t)mi_model_rpt_beats(two.md_words, two.clone_bytes), 2);

  /* 0.25 tokens per ns into a bucket of one token */
  mi_model_rpt_write(base + MI_RPT_RATE, 0x40000000u, 1000, 1000);
  mi_model_rpt_write(base + MI_RPT_BURST, 1u, 1000, 1000);
  check("0.75 tokens", (uint64_t)mi_model_rpt_request(&one, 1003, 1000, 0, -1, &out),
        MI_RPT_DROP_TOKEN);
  check("1.5 tokens, half kept",
        (uint64_t)mi_model_rpt_request(&one, 1006, 1003, 0, -1, &out), MI_RPT_SENT);
  check("kept half and its cycle",
        (uint64_t)mi_model_rpt_request(&one, 1008, 1006, 0, -1, &out), MI_RPT_SENT);
  check("3.25 tokens used up to the size",
        (uint64_t)mi_model_rpt_request(&two, 1021, 1012, 0, -1, &out), MI_RPT_DROP_TOKEN);

  /* a bucket of two tokens for two-beat reports */
  mi_model_rpt_write(base + MI_RPT_BURST, 2u, 1021, 1021);
  check("1.75 tokens for two beats",
        (uint64_t)mi_model_rpt_request(&two, 1024, 1021, 0, -1, &out), MI_RPT_DROP_TOKEN);
  check("2.5 tokens for two beats",
        (uint64_t)mi_model_rpt_request(&two, 1027, 1024, 0, -1, &out), MI_RPT_SENT);
  check("kept half to two tokens",
        (uint64_t)mi_model_rpt_request(&two, 1033, 1030, 0, -1, &out), MI_RPT_SENT);

  /* A full bucket with the gain of the write's own cycle, then 0.375 tokens
   * per ns from the write on */
  mi_model_rpt_write(base + MI_RPT_RATE, 0x60000000u, 1042, 1041);
  check("2.25 tokens at the write",
        (uint64_t)mi_model_rpt_request(&two, 1042, 1041, 0, -1, &out), MI_RPT_SENT);
  check("quarter kept past the write",
        (uint64_t)mi_model_rpt_request(&one, 1044, 1043, 0, -1, &out), MI_RPT_SENT);
  check("bucket cap model errors", (uint64_t)mi_model_errors(), 0);
  while (mi_model_rpt_held() > 0) {
    mi_model_rpt_left();
  }
}

/* The flow of test_report holds the one valid record. Its frame reads and
 * writes back the whole word: one event for the three bad neighbours,
 * shown by the first uncorrectable one, which is stored invalid. */
static void test_flow_word(void)
{
  int      record = mi_model_fw_valid(0);
  uint32_t first  = (uint32_t)record & ~3u;
  uint32_t other[3];
  uint32_t ram30  = MI_REG_ECC_LOG + 16u * 30u;
  int      count  = 0;
  uint32_t k;

  check("one flow record in use", (uint64_t)(record >= 0 && mi_model_fw_valid(1) < 0), 1);
  if (record < 0) {
    return;
  }

  /* neighbours written with data */
  for (k = first; k < first + 4u; k++) {
    if (k == (uint32_t)record) {
      continue;
    }
    other[count++] = k;
    set(MI_REG_TBL_WDATA, 0x100u + k);
    set(MI_REG_TBL_WDATA + 4u, 0x80000000u);
    set(MI_REG_TBL_INDEX, k);
    set(MI_REG_TBL_CMD, 0x51u);
  }
  set(MI_REG_COUNTER_CLEAR, 1);
  set(MI_REG_IRQ_STATUS, 0x3Fu);

  mi_model_ecc_inject(MI_RAM_FLOW, other[0], 1, 0x0C1u, 0);
  mi_model_ecc_inject(MI_RAM_FLOW, other[1], 2, 0x035u, 0);
  mi_model_ecc_inject(MI_RAM_FLOW, other[2], 2, 0x027u, 0);
  mi_model_frame(&frame_in, &frame_out);
  check("flow word corrected count", reg(ram30), 1);
  check("flow word uncorrected count", reg(ram30 + 4u), 1);
  check("flow word address", reg(ram30 + 8u), first / 4u);
  check("flow word info", reg(ram30 + 12u), 0x10035u);
  check("flow word interrupts", reg(MI_REG_IRQ_STATUS) & 0x3u, 0x3u);
  check("flow word written back", (uint64_t)mi_model_ecc_faults(), 0);

  /* corrected neighbour kept, uncorrectable ones invalid */
  for (k = 0; k < 3u; k++) {
    set(MI_REG_TBL_INDEX, other[k]);
    set(MI_REG_TBL_CMD, 0x50u);
    check("neighbour read status", reg(MI_REG_TBL_STATUS), 0x02u);
    check("neighbour low word", reg(MI_REG_TBL_RDATA), k == 0 ? 0x100u + other[k] : 0u);
    check("neighbour high word", reg(MI_REG_TBL_RDATA + 4u), k == 0 ? 0x80000000u : 0u);
  }
  check("flow word counts unchanged by reads", reg(ram30) + reg(ram30 + 4u), 2);

  /* a table read logs the word and leaves it as it is */
  mi_model_ecc_inject(MI_RAM_FLOW, other[1], 1, 0x0C1u, 0);
  set(MI_REG_TBL_INDEX, other[0]);
  set(MI_REG_TBL_CMD, 0x50u);
  check("read of a clean record status", reg(MI_REG_TBL_STATUS), 0x02u);
  check("read of a clean record logs its word", reg(ram30), 2);
  check("read of a clean record leaves the fault", (uint64_t)mi_model_ecc_faults(), 1);
  mi_model_frame(&frame_in, &frame_out);
  check("frame after the read logs the word", reg(ram30), 3);
  check("frame after the read writes back", (uint64_t)mi_model_ecc_faults(), 0);

  /* two uncorrectable neighbours met by a table write, then by a scrub */
  for (k = 0; k < 2u; k++) {
    set(MI_REG_TBL_WDATA, 0x100u + other[k]);
    set(MI_REG_TBL_WDATA + 4u, 0x80000000u);
    set(MI_REG_TBL_INDEX, other[k]);
    set(MI_REG_TBL_CMD, 0x51u);
  }
  set(MI_REG_COUNTER_CLEAR, 1);
  mi_model_ecc_inject(MI_RAM_FLOW, other[0], 2, 0x035u, 0);
  mi_model_ecc_inject(MI_RAM_FLOW, other[1], 2, 0x027u, 0);
  set(MI_REG_TBL_WDATA, 0x200u);
  set(MI_REG_TBL_WDATA + 4u, 0x80000000u);
  set(MI_REG_TBL_INDEX, other[2]);
  set(MI_REG_TBL_CMD, 0x51u);
  check("write over two doubles, uncorrected count", reg(ram30 + 4u), 1);
  check("write over two doubles, corrected count", reg(ram30), 0);
  check("write over two doubles, info", reg(ram30 + 12u), 0x10000u | (other[0] < other[1] ? 0x035u : 0x027u));
  check("write over two doubles, words left", (uint64_t)mi_model_ecc_faults(), 0);
  for (k = 0; k < 2u; k++) {
    set(MI_REG_TBL_INDEX, other[k]);
    set(MI_REG_TBL_CMD, 0x50u);
    check("double neighbour stored invalid", reg(MI_REG_TBL_RDATA + 4u), 0);
  }
  set(MI_REG_TBL_INDEX, other[2]);
  set(MI_REG_TBL_CMD, 0x50u);
  check("record written", reg(MI_REG_TBL_RDATA), 0x200u);
  mi_model_ecc_inject(MI_RAM_FLOW, other[0], 2, 0x035u, 0);
  mi_model_ecc_inject(MI_RAM_FLOW, other[2], 2, 0x027u, 0);
  mi_model_ecc_scrub(MI_RAM_FLOW, first, first / 4u);
  check("scrub over two doubles, uncorrected count", reg(ram30 + 4u), 2);
  check("scrub over two doubles, words left", (uint64_t)mi_model_ecc_faults(), 0);
}

/* ========================================================================= */
/* ECC log                                                                   */
/* ========================================================================= */

/* Stateful register 7 of stage 2 (RAM 14) and program 5 of stage 1 (RAM 8) */
static void test_ecc_log(void)
{
  mi_model_reset();
  set(MI_REG_IRQ_ENABLE, 0x3u);

  /* a single-bit error read through indirect access is corrected and logged */
  mi_model_ecc_inject(14, 7, 1, 0x15u, 0);
  set(MI_REG_TBL_INDEX, 7);
  set(MI_REG_TBL_CMD, 0x240u);
  check("ECC read status corrected", reg(MI_REG_TBL_STATUS), 0x06u);
  check("ECC corrected count", reg(MI_REG_ECC_LOG + 16u * 14u), 1);
  check("ECC last address", reg(MI_REG_ECC_LOG + 16u * 14u + 8u), 7);
  check("ECC info corrected", reg(MI_REG_ECC_LOG + 16u * 14u + 12u), 0x15u);
  check("ECC corrected interrupt", reg(MI_REG_IRQ_STATUS), MI_IRQ_ECC_CORR);
  check("ECC corrected irq level", (uint64_t)mi_model_irq(), 1);

  /* a write stores valid check bits */
  set(MI_REG_TBL_CMD, 0x241u);
  set(MI_REG_TBL_CMD, 0x240u);
  check("ECC status after rewrite", reg(MI_REG_TBL_STATUS), 0x02u);
  check("ECC faults after rewrite", (uint64_t)mi_model_ecc_faults(), 0);

  /* a double-bit error sets the per-RAM bit and the info flag */
  mi_model_ecc_inject(8, 5, 2, 0x2A3u, 0);
  set(MI_REG_TBL_INDEX, 5);
  set(MI_REG_TBL_CMD, 0x130u);
  check("ECC read status uncorrected", reg(MI_REG_TBL_STATUS), 0x0Au);
  check("ECC uncorrected count", reg(MI_REG_ECC_LOG + 16u * 8u + 4u), 1);
  check("ECC info uncorrected", reg(MI_REG_ECC_LOG + 16u * 8u + 12u), 0x102A3u);
  check("ECC_UNCORR bit", reg(MI_REG_ECC_UNCORR), 1u << 8);
  check("ECC uncorrected interrupt", reg(MI_REG_IRQ_STATUS), 0x3u);

  /* COUNTER_CLEAR clears the counts only, W1C clears ECC_UNCORR */
  set(MI_REG_COUNTER_CLEAR, 1);
  check("ECC count cleared", reg(MI_REG_ECC_LOG + 16u * 8u + 4u), 0);
  check("ECC address kept", reg(MI_REG_ECC_LOG + 16u * 8u + 8u), 5);
  check("ECC info kept", reg(MI_REG_ECC_LOG + 16u * 8u + 12u), 0x102A3u);
  set(MI_REG_ECC_UNCORR, 1u << 8);
  check("ECC_UNCORR cleared", reg(MI_REG_ECC_UNCORR), 0);
  set(MI_REG_IRQ_STATUS, 0x3u);
  check("ECC irq cleared", (uint64_t)mi_model_irq(), 0);
  mi_model_reset();
}

/* ========================================================================= */
/* Flow watch slot by slot                                                   */
/* ========================================================================= */

/* One flow hashed on container 0, latency buckets of 16 ns and a delta of
 * three buckets, as section 8.2 gives them */
static void test_fw_slot(void)
{
  uint32_t cont[64];
  uint64_t now = 1000;
  int      record;

  mi_model_reset();
  memset(cont, 0, sizeof(cont));
  cont[0] = 0x0A000001u;
  cont[1] = 0x12345678u;
  set(MI_REG_CTRL, MI_CTRL_FW);
  set(MI_REG_FW_HASH_SEL, 0x80000000u);
  set(MI_REG_FW_LAT_SHIFT, 4);
  set(MI_REG_FW_LAT_DELTA, 3);

  check("slot new flow", mi_model_fw_frame(cont, 1, 0, now - 160, now, 1), 0x04);
  check("slot same buckets", mi_model_fw_frame(cont, 1, 0, now - 160, now, 1), 0);
  cont[1] = 0;
  check("slot unhashed container", mi_model_fw_frame(cont, 1, 0, now - 175, now, 1), 0);
  check("slot two buckets apart", mi_model_fw_frame(cont, 1, 0, now - 12 * 16, now, 1), 0);
  check("slot three buckets apart", mi_model_fw_frame(cont, 1, 0, now - 13 * 16, now, 1), 0x01);
  check("slot control word off", mi_model_fw_frame(cont, 1, 0, now - 160, now, 0), 0);
  set(MI_REG_CTRL, 0);
  check("slot CTRL.fw_enable off", mi_model_fw_frame(cont, 1, 0, now - 160, now, 1), 0);
  set(MI_REG_CTRL, MI_CTRL_FW);

  /* ageing by the scrub of the word, named by any of its records */
  record = mi_model_fw_valid(0);
  check("slot one record", (uint64_t)(record >= 0 && mi_model_fw_valid(1) < 0), 1);
  if (record < 0) {
    return;
  }
  now += (1u << 29) - 1u;
  mi_model_fw_scrub((uint32_t)record | 3u, now);
  check("slot young record", mi_model_fw_frame(cont, 1, 0, now - 13 * 16, now, 1), 0);
  now += 1;
  mi_model_fw_scrub((uint32_t)record & ~3u, now);
  check("slot aged record", mi_model_fw_frame(cont, 1, 0, now - 13 * 16, now, 1), 0x10);
  check("slot refresh_due cleared", mi_model_fw_frame(cont, 1, 0, now - 13 * 16, now, 1), 0);

  /* hysteresis on latency, high threshold 1 ns, low 0 ns */
  set(MI_REG_TBL_WDATA, 1);
  set(MI_REG_TBL_WDATA + 4u, 0);
  set(MI_REG_TBL_WDATA + 8u, 0x08u);
  set(MI_REG_TBL_INDEX, 5);
  set(MI_REG_TBL_CMD, 0x61u);
  check("slot upward crossing", mi_model_fw_frame(cont, 5, 0, now - 13 * 16 - 1, now, 1), 0x20);
  check("slot downward crossing", mi_model_fw_frame(cont, 5, 0, now, now, 1), 0x41);
  mi_model_reset();
}

/* ========================================================================= */
/* Main                                                                      */
/* ========================================================================= */

int main(void)
{
  bus = mi_drv_model_bus();

  test_checksum();
  test_checksum_form();
  test_crc();
  test_registers();
  test_receive();
  test_bitmap12();
  test_udp_zero();
  test_latency();
  test_stack12();
  test_reduced_program();
  test_jumbo();
  test_oversize();
  test_length_saturation();
  test_block();
  test_length_unknown();
  test_dscp();
  test_stage();
  test_em_row();
  test_cuckoo();
  test_report();
  test_flow_word();
  test_fw_slot();
  test_ecc_log();
  test_rpt_request();
  test_rpt_beats();
  test_rpt_cap();
  test_strip_edit();
  test_sink_round_trip();
  test_sink_errors();
  test_sink_window_edge();
  test_sink_report();
  test_sink_write_back();
  check("model errors", (uint64_t)mi_model_errors(), 0);

  printf("%d checks, %d failures\n", checks, failures);
  if (failures != 0) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
