/* ------------------------------------------------------------------------- */
/* mi_driver.h : register-level program and table drivers                    */
/* ------------------------------------------------------------------------- */
#ifndef MI_DRIVER_H
#define MI_DRIVER_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ========================================================================= */
/* Write sink                                                                */
/* ========================================================================= */

/* Every write must be performed in order. After a write to TBL_CMD the
 * target must finish the command (TBL_STATUS.busy low) before the next. */
typedef void (*mi_drv_write_fn)(void *context, uint32_t addr, uint32_t data);

typedef struct {
  mi_drv_write_fn write;
  void           *context;
} mi_drv_bus_t;

/* A bus that writes straight into the reference model */
mi_drv_bus_t mi_drv_model_bus(void);

/* ========================================================================= */
/* Default parse program                                                     */
/* ========================================================================= */

enum {
  MI_DRV_ST_ACCEPT = 0,
  MI_DRV_ST_ETH    = 1,
  MI_DRV_ST_VLAN1  = 2,
  MI_DRV_ST_VLAN2  = 3,
  MI_DRV_ST_IPV4   = 4,
  MI_DRV_ST_IPV6   = 5,
  MI_DRV_ST_EXT1   = 6,
  MI_DRV_ST_EXT2   = 7,
  MI_DRV_ST_UDP    = 8,
  MI_DRV_ST_TCP    = 9,
  MI_DRV_ST_IETH   = 10,
  MI_DRV_ST_IIPV4  = 11,
  MI_DRV_ST_IIPV6  = 12,
  MI_DRV_ST_IUDP   = 13,
  MI_DRV_ST_ITCP   = 14,
  MI_DRV_ST_SHIM   = 15,
  MI_DRV_ST_TEL    = 16
};

/* Header instances of the default program */
enum {
  MI_DRV_INST_ETH   = 0,
  MI_DRV_INST_VLAN1 = 1,
  MI_DRV_INST_VLAN2 = 2,
  MI_DRV_INST_IP    = 3,
  MI_DRV_INST_EXT1  = 4,
  MI_DRV_INST_EXT2  = 5,
  MI_DRV_INST_L4    = 6,
  MI_DRV_INST_IETH  = 8,
  MI_DRV_INST_IIP   = 9,
  MI_DRV_INST_IL4   = 10,
  MI_DRV_INST_SHIM  = 11,
  MI_DRV_INST_TEL   = 12
};

/* First container of each header in the default container map */
enum {
  MI_DRV_C_ETH   = 0,
  MI_DRV_C_VLAN1 = 4,
  MI_DRV_C_VLAN2 = 5,
  MI_DRV_C_IP    = 6,
  MI_DRV_C_L4    = 16,
  MI_DRV_C_IETH  = 21,
  MI_DRV_C_IIP   = 25,
  MI_DRV_C_IL4   = 35,
  MI_DRV_C_SHIM  = 40,
  MI_DRV_C_TEL   = 41,
  MI_DRV_C_EXT1  = 43,
  MI_DRV_C_EXT2  = 44,
  MI_DRV_C_FREE  = 45
};

/* Header instances and containers of the reduced program that differ from
 * the default ones. It parses Ethernet, IPv4 or IPv6, UDP or TCP and the
 * telemetry block, and has no VLAN tags, IPv6 extension headers or tunnels. */
enum {
  MI_DRV_RINST_SHIM = 4,
  MI_DRV_RINST_TEL  = 5
};

enum {
  MI_DRV_RC_L4 = 4
};

/* Writes graph, container map and PRS registers of one bank, which must be
 * the inactive one (bank 1 after reset). A DSCP mask of zero leaves the
 * shim behind TCP out. The default program needs the full-size parser, and
 * the reduced program fits 16 entries, six steps and eight instances. */
void mi_drv_default_parse(const mi_drv_bus_t *bus, int bank, uint16_t shim_port,
                          uint8_t dscp_value, uint8_t dscp_mask);
void mi_drv_reduced_parse(const mi_drv_bus_t *bus, int bank, uint16_t shim_port,
                          uint8_t dscp_value, uint8_t dscp_mask);
void mi_drv_bank_switch(const mi_drv_bus_t *bus);

/* Position in the default parse graph of a programmed graph entry, given
 * its key word 1, key, mask and next-state word, or -1 when the default
 * program has no such entry */
int mi_drv_default_edge(uint32_t keyx, uint32_t key, uint32_t mask, uint32_t next);
int mi_drv_default_edges(void);

/* ========================================================================= */
/* Stage programming                                                         */
/* ========================================================================= */

enum {
  MI_DRV_TBL_EM     = 0,
  MI_DRV_TBL_TCAM   = 1,
  MI_DRV_TBL_RESULT = 2,
  MI_DRV_TBL_PROG   = 3,
  MI_DRV_TBL_SAL    = 4,
  MI_DRV_TBL_FLOW   = 5,
  MI_DRV_TBL_HYST   = 6
};

uint32_t mi_drv_opnd(int kind, int index);
uint32_t mi_drv_op(int code, int dst, uint32_t a, uint32_t b, int pred);
uint64_t mi_drv_sal_instr(uint32_t cmp_opnd, int cmp, uint32_t lo_opnd, int lo_true,
                          int lo_false, uint32_t hi_opnd, int hi_true, int hi_false,
                          int out_sel);

void mi_drv_table_write(const mi_drv_bus_t *bus, int table, int stage, uint32_t index,
                        const uint32_t *words, int count);
void mi_drv_table_read(const mi_drv_bus_t *bus, int table, int stage, uint32_t index);

void mi_drv_stage_enable(const mi_drv_bus_t *bus, int stage, int enable);
void mi_drv_stage_keys(const mi_drv_bus_t *bus, int stage, const uint8_t em_sel[4],
                       const uint32_t em_mask[4], const uint8_t tcm_sel[4],
                       const uint32_t tcm_mask[4]);
void mi_drv_stage_default(const mi_drv_bus_t *bus, int stage, int action,
                          const uint32_t data[4]);
void mi_drv_stage_sal_ctrl(const mi_drv_bus_t *bus, int stage, int index_word,
                           int out_cont, int out_enable, int pred_bit, int pred_enable);
void mi_drv_stage_sal_instr(const mi_drv_bus_t *bus, int stage, int number, uint64_t instr);
void mi_drv_program(const mi_drv_bus_t *bus, int stage, int program,
                    const uint32_t ops[16], int sal_enable, int sal_instr);
void mi_drv_tcam(const mi_drv_bus_t *bus, int stage, int entry, const uint32_t value[4],
                 const uint32_t mask[4], int valid, int action, const uint32_t data[4]);

/* ========================================================================= */
/* Sink ports                                                                */
/* ========================================================================= */

/* Bit p of ports gives the sink bit of frames to local egress port p */
void mi_drv_sink_ports(const mi_drv_bus_t *bus, uint8_t ports);

/* ========================================================================= */
/* Telemetry source for round-trip tests                                     */
/* ========================================================================= */

typedef struct {
  uint16_t shim_port;
  uint8_t  shim_dscp;
  uint16_t bitmap;
  uint8_t  rhc;
  uint16_t domain;
} mi_drv_source_t;

/* Instruments a plain frame as a telemetry source would: shim and
 * telemetry header inserted behind the carrier, the first UDP or TCP header
 * behind Ethernet, up to two VLAN tags and IPv4 or IPv6 with up to two
 * extension headers. The carrier's destination port (or the DSCP of its IP
 * header for TCP) moves to the shim's next field, and lengths and
 * checksums are updated incrementally, a UDP checksum of zero staying zero.
 * Returns the new length, or -1 for a frame without a carrier. out needs
 * room for len + 12 bytes. No register is written. */
int mi_drv_source_frame(const mi_drv_source_t *source, const uint8_t *in, int len,
                        uint8_t *out);

/* ========================================================================= */
/* Exact-match cuckoo insert                                                 */
/* ========================================================================= */

/* The driver keeps its own copy of every exact-match table it has written.
 * Keys are the masked 128-bit keys, word 0 holding bits 31:0. */
void mi_drv_em_clear(void);
int  mi_drv_em_insert(const mi_drv_bus_t *bus, int stage, const uint32_t key[4], int action,
                      const uint32_t data[4]);
int  mi_drv_em_delete(const mi_drv_bus_t *bus, int stage, const uint32_t key[4]);
int  mi_drv_em_count(int stage);

#ifdef __cplusplus
}
#endif

#endif
