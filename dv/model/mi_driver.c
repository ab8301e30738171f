/* ------------------------------------------------------------------------- */
/* mi_driver.c : register-level program and table drivers                    */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_driver.h"
#include "mi_model_int.h"

/* ========================================================================= */
/* Write sinks                                                               */
/* ========================================================================= */

static void model_write(void *context, uint32_t addr, uint32_t data)
{
  (void)context;
  if (mi_model_reg_write(addr, data, 0xFu) != 0) {
    mi_model_error("driver write refused");
  }
}

mi_drv_bus_t mi_drv_model_bus(void)
{
  mi_drv_bus_t bus;

  bus.write   = model_write;
  bus.context = 0;
  return bus;
}

static void bus_write(const mi_drv_bus_t *bus, uint32_t addr, uint32_t data)
{
  bus->write(bus->context, addr, data);
}

/* ========================================================================= */
/* Default parse program                                                     */
/* ========================================================================= */

#define FLAG_PORT 0x100u
#define FLAG_DSCP 0x200u

typedef struct {
  uint8_t  state;
  uint32_t flags;
  uint32_t key;
  uint32_t mask;
  uint8_t  next;
  uint8_t  instance;
  uint8_t  hclass;
  uint8_t  len_base;
  uint8_t  len_mask;
  uint8_t  len_shift;
  uint8_t  len_scale;
} graph_entry_t;

/* Key and length offsets each state expects of its header */
static void state_offsets(int state, uint32_t *key_off, uint32_t *len_off)
{
  *key_off = 0;
  *len_off = 0;
  switch (state) {
    case MI_DRV_ST_ETH:
    case MI_DRV_ST_IETH:
      *key_off = 12;
      break;
    case MI_DRV_ST_VLAN1:
    case MI_DRV_ST_VLAN2:
      *key_off = 2;
      break;
    case MI_DRV_ST_IPV4:
    case MI_DRV_ST_IIPV4:
      *key_off = 6;
      break;
    case MI_DRV_ST_IPV6:
    case MI_DRV_ST_IIPV6:
      *key_off = 4;
      break;
    case MI_DRV_ST_EXT1:
    case MI_DRV_ST_EXT2:
      *len_off = 1;
      break;
    case MI_DRV_ST_UDP:
      *len_off = 8;
      break;
    case MI_DRV_ST_TCP:
    case MI_DRV_ST_ITCP:
      *len_off = 12;
      break;
    default:
      break;
  }
}

#define ETYPE(t) ((uint32_t)(t) << 16), 0xFFFF0000u
#define IP4PROTO(p) (uint32_t)(p), 0x1FFF00FFu
#define IP6NEXT(p) ((uint32_t)(p) << 8), 0x0000FF00u
#define EXTNEXT(p) ((uint32_t)(p) << 24), 0xFF000000u
#define ANY 0u, 0u

/* IPv4 keys also require a zero fragment offset, so later fragments stop
 * after the IP header. The tunnel headers share a step with their UDP
 * header, which keeps the deepest stack within twelve steps. */
/* state, flags, key and mask, next state, instance, class, length rule */
static const graph_entry_t default_graph[] = {
    {MI_DRV_ST_ETH,   0,         ETYPE(0x8100),  MI_DRV_ST_VLAN1,  MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_ETH,   0,         ETYPE(0x88A8),  MI_DRV_ST_VLAN1,  MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_ETH,   0,         ETYPE(0x0800),  MI_DRV_ST_IPV4,   MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_ETH,   0,         ETYPE(0x86DD),  MI_DRV_ST_IPV6,   MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_ETH,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_VLAN1, 0,         ETYPE(0x8100),  MI_DRV_ST_VLAN2,  MI_DRV_INST_VLAN1, MI_CLASS_OTHER, 4,  0,    0, 0},
    {MI_DRV_ST_VLAN1, 0,         ETYPE(0x0800),  MI_DRV_ST_IPV4,   MI_DRV_INST_VLAN1, MI_CLASS_OTHER, 4,  0,    0, 0},
    {MI_DRV_ST_VLAN1, 0,         ETYPE(0x86DD),  MI_DRV_ST_IPV6,   MI_DRV_INST_VLAN1, MI_CLASS_OTHER, 4,  0,    0, 0},
    {MI_DRV_ST_VLAN1, 0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_VLAN1, MI_CLASS_OTHER, 4,  0,    0, 0},
    {MI_DRV_ST_VLAN2, 0,         ETYPE(0x0800),  MI_DRV_ST_IPV4,   MI_DRV_INST_VLAN2, MI_CLASS_OTHER, 4,  0,    0, 0},
    {MI_DRV_ST_VLAN2, 0,         ETYPE(0x86DD),  MI_DRV_ST_IPV6,   MI_DRV_INST_VLAN2, MI_CLASS_OTHER, 4,  0,    0, 0},
    {MI_DRV_ST_VLAN2, 0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_VLAN2, MI_CLASS_OTHER, 4,  0,    0, 0},
    {MI_DRV_ST_IPV4,  0,         IP4PROTO(17),   MI_DRV_ST_UDP,    MI_DRV_INST_IP,    MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IPV4,  0,         IP4PROTO(6),    MI_DRV_ST_TCP,    MI_DRV_INST_IP,    MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IPV4,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IP,    MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IPV6,  0,         IP6NEXT(0),     MI_DRV_ST_EXT1,   MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IPV6,  0,         IP6NEXT(43),    MI_DRV_ST_EXT1,   MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IPV6,  0,         IP6NEXT(60),    MI_DRV_ST_EXT1,   MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IPV6,  0,         IP6NEXT(17),    MI_DRV_ST_UDP,    MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IPV6,  0,         IP6NEXT(6),     MI_DRV_ST_TCP,    MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IPV6,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_EXT1,  0,         EXTNEXT(0),     MI_DRV_ST_EXT2,   MI_DRV_INST_EXT1,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT1,  0,         EXTNEXT(43),    MI_DRV_ST_EXT2,   MI_DRV_INST_EXT1,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT1,  0,         EXTNEXT(60),    MI_DRV_ST_EXT2,   MI_DRV_INST_EXT1,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT1,  0,         EXTNEXT(17),    MI_DRV_ST_UDP,    MI_DRV_INST_EXT1,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT1,  0,         EXTNEXT(6),     MI_DRV_ST_TCP,    MI_DRV_INST_EXT1,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT1,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_EXT1,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT2,  0,         EXTNEXT(17),    MI_DRV_ST_UDP,    MI_DRV_INST_EXT2,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT2,  0,         EXTNEXT(6),     MI_DRV_ST_TCP,    MI_DRV_INST_EXT2,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_EXT2,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_EXT2,  MI_CLASS_OTHER, 8,  0xFF, 0, 3},
    {MI_DRV_ST_UDP,   FLAG_PORT, ANY,            MI_DRV_ST_SHIM,   MI_DRV_INST_L4,    MI_CLASS_UDP,   8,  0,    0, 0},
    {MI_DRV_ST_UDP,   0,         4789u, 0xFFFFu, MI_DRV_ST_IETH,   MI_DRV_INST_L4,    MI_CLASS_UDP,   16, 0,    0, 0},
    {MI_DRV_ST_UDP,   0,         6081u, 0xFFFFu, MI_DRV_ST_IETH,   MI_DRV_INST_L4,    MI_CLASS_UDP,   16, 0x3F, 0, 2},
    {MI_DRV_ST_UDP,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_L4,    MI_CLASS_UDP,   8,  0,    0, 0},
    {MI_DRV_ST_TCP,   FLAG_DSCP, ANY,            MI_DRV_ST_SHIM,   MI_DRV_INST_L4,    MI_CLASS_TCP,   0,  0xF0, 4, 2},
    {MI_DRV_ST_TCP,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_L4,    MI_CLASS_TCP,   0,  0xF0, 4, 2},
    {MI_DRV_ST_IETH,  0,         ETYPE(0x0800),  MI_DRV_ST_IIPV4,  MI_DRV_INST_IETH,  MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_IETH,  0,         ETYPE(0x86DD),  MI_DRV_ST_IIPV6,  MI_DRV_INST_IETH,  MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_IETH,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IETH,  MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_IIPV4, 0,         IP4PROTO(17),   MI_DRV_ST_IUDP,   MI_DRV_INST_IIP,   MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IIPV4, 0,         IP4PROTO(6),    MI_DRV_ST_ITCP,   MI_DRV_INST_IIP,   MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IIPV4, 0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IIP,   MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IIPV6, 0,         IP6NEXT(17),    MI_DRV_ST_IUDP,   MI_DRV_INST_IIP,   MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IIPV6, 0,         IP6NEXT(6),     MI_DRV_ST_ITCP,   MI_DRV_INST_IIP,   MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IIPV6, 0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IIP,   MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IUDP,  FLAG_PORT, ANY,            MI_DRV_ST_SHIM,   MI_DRV_INST_IL4,   MI_CLASS_UDP,   8,  0,    0, 0},
    {MI_DRV_ST_IUDP,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IL4,   MI_CLASS_UDP,   8,  0,    0, 0},
    {MI_DRV_ST_ITCP,  FLAG_DSCP, ANY,            MI_DRV_ST_SHIM,   MI_DRV_INST_IL4,   MI_CLASS_TCP,   0,  0xF0, 4, 2},
    {MI_DRV_ST_ITCP,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IL4,   MI_CLASS_TCP,   0,  0xF0, 4, 2},
    {MI_DRV_ST_SHIM,  0,         ANY,            MI_DRV_ST_TEL,    MI_DRV_INST_SHIM,  MI_CLASS_SHIM,  4,  0,    0, 0},
    {MI_DRV_ST_TEL,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_TEL,   MI_CLASS_TEL,   8,  0,    0, 0},
};

#define GRAPH_ENTRIES ((int)(sizeof(default_graph) / sizeof(default_graph[0])))

int mi_drv_default_edges(void)
{
  return GRAPH_ENTRIES;
}

int mi_drv_default_edge(uint32_t keyx, uint32_t key, uint32_t mask, uint32_t next)
{
  int i;

  for (i = 0; i < GRAPH_ENTRIES; i++) {
    const graph_entry_t *g = &default_graph[i];

    if (g->state == (keyx & 0xFFu) && g->flags == (keyx & (FLAG_PORT | FLAG_DSCP)) &&
        g->key == key && g->mask == mask && g->next == (next & 0xFFu)) {
      return i;
    }
  }
  return -1;
}

/* Reduced program: Ethernet, IPv4 or IPv6, UDP or TCP, shim and telemetry
 * header, so every header class within five steps and 15 entries */
static const graph_entry_t reduced_graph[] = {
    {MI_DRV_ST_ETH,   0,         ETYPE(0x0800),  MI_DRV_ST_IPV4,   MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_ETH,   0,         ETYPE(0x86DD),  MI_DRV_ST_IPV6,   MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_ETH,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_ETH,   MI_CLASS_OTHER, 14, 0,    0, 0},
    {MI_DRV_ST_IPV4,  0,         IP4PROTO(17),   MI_DRV_ST_UDP,    MI_DRV_INST_IP,    MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IPV4,  0,         IP4PROTO(6),    MI_DRV_ST_TCP,    MI_DRV_INST_IP,    MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IPV4,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IP,    MI_CLASS_IPV4,  0,  0x0F, 0, 2},
    {MI_DRV_ST_IPV6,  0,         IP6NEXT(17),    MI_DRV_ST_UDP,    MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IPV6,  0,         IP6NEXT(6),     MI_DRV_ST_TCP,    MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_IPV6,  0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_IP,    MI_CLASS_IPV6,  40, 0,    0, 0},
    {MI_DRV_ST_UDP,   FLAG_PORT, ANY,            MI_DRV_ST_SHIM,   MI_DRV_INST_L4,    MI_CLASS_UDP,   8,  0,    0, 0},
    {MI_DRV_ST_UDP,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_L4,    MI_CLASS_UDP,   8,  0,    0, 0},
    {MI_DRV_ST_TCP,   FLAG_DSCP, ANY,            MI_DRV_ST_SHIM,   MI_DRV_INST_L4,    MI_CLASS_TCP,   0,  0xF0, 4, 2},
    {MI_DRV_ST_TCP,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_INST_L4,    MI_CLASS_TCP,   0,  0xF0, 4, 2},
    {MI_DRV_ST_SHIM,  0,         ANY,            MI_DRV_ST_TEL,    MI_DRV_RINST_SHIM, MI_CLASS_SHIM,  4,  0,    0, 0},
    {MI_DRV_ST_TEL,   0,         ANY,            MI_DRV_ST_ACCEPT, MI_DRV_RINST_TEL,  MI_CLASS_TEL,   8,  0,    0, 0},
};

#define REDUCED_ENTRIES ((int)(sizeof(reduced_graph) / sizeof(reduced_graph[0])))

typedef struct {
  uint8_t instance;
  uint8_t first_word;
  uint8_t words;
  uint8_t container;
  uint8_t byte_mask;
} map_run_t;

/* Container runs: header instance, first word, word count, first container
 * and byte mask. Ethernet type words are masked to their two bytes. */
static const map_run_t default_map[] = {
    {MI_DRV_INST_ETH,   0, 3,  MI_DRV_C_ETH,      0xF},
    {MI_DRV_INST_ETH,   3, 1,  MI_DRV_C_ETH + 3,  0xC},
    {MI_DRV_INST_VLAN1, 0, 1,  MI_DRV_C_VLAN1,    0xF},
    {MI_DRV_INST_VLAN2, 0, 1,  MI_DRV_C_VLAN2,    0xF},
    {MI_DRV_INST_IP,    0, 10, MI_DRV_C_IP,       0xF},
    {MI_DRV_INST_L4,    0, 5,  MI_DRV_C_L4,       0xF},
    {MI_DRV_INST_IETH,  0, 3,  MI_DRV_C_IETH,     0xF},
    {MI_DRV_INST_IETH,  3, 1,  MI_DRV_C_IETH + 3, 0xC},
    {MI_DRV_INST_IIP,   0, 10, MI_DRV_C_IIP,      0xF},
    {MI_DRV_INST_IL4,   0, 5,  MI_DRV_C_IL4,      0xF},
    {MI_DRV_INST_SHIM,  0, 1,  MI_DRV_C_SHIM,     0xF},
    {MI_DRV_INST_TEL,   0, 2,  MI_DRV_C_TEL,      0xF},
    {MI_DRV_INST_EXT1,  0, 1,  MI_DRV_C_EXT1,     0xF},
    {MI_DRV_INST_EXT2,  0, 1,  MI_DRV_C_EXT2,     0xF},
};

static const map_run_t reduced_map[] = {
    {MI_DRV_INST_ETH,   0, 3,  MI_DRV_C_ETH,      0xF},
    {MI_DRV_INST_ETH,   3, 1,  MI_DRV_C_ETH + 3,  0xC},
    {MI_DRV_INST_L4,    0, 2,  MI_DRV_RC_L4,      0xF},
    {MI_DRV_INST_IP,    0, 10, MI_DRV_C_IP,       0xF},
};

#define DEFAULT_RUNS ((int)(sizeof(default_map) / sizeof(default_map[0])))
#define REDUCED_RUNS ((int)(sizeof(reduced_map) / sizeof(reduced_map[0])))

static uint32_t cmap_word(int instance, int word, uint32_t byte_mask)
{
  return 0x80000000u | ((uint32_t)instance << 10) | ((uint32_t)word << 4) | byte_mask;
}

static void write_parse(const mi_drv_bus_t *bus, int bank, const graph_entry_t *graph,
                        int entries, const map_run_t *map, int runs, uint16_t shim_port,
                        uint8_t dscp_value, uint8_t dscp_mask)
{
  uint32_t base = MI_REG_BANK_BASE + MI_REG_BANK_STRIDE * (uint32_t)(bank & 1);
  uint32_t cmap[MI_CONTS];
  uint32_t key_off;
  uint32_t len_off;
  int      entry = 0;
  int      i;
  int      w;

  /* graph, leaving out the DSCP entries when no DSCP is configured */
  for (i = 0; i < entries; i++) {
    const graph_entry_t *g    = &graph[i];
    uint32_t             addr = base + 32u * (uint32_t)entry;

    if ((g->flags & FLAG_DSCP) && dscp_mask == 0) {
      continue;
    }
    state_offsets(g->next, &key_off, &len_off);
    bus_write(bus, addr + 0x00u, g->key);
    bus_write(bus, addr + 0x04u, 0x80000000u | g->flags | g->state);
    bus_write(bus, addr + 0x08u, g->mask);
    bus_write(bus, addr + 0x0Cu, g->flags | 0xFFu);
    bus_write(bus, addr + 0x10u, (uint32_t)g->next | (key_off << 8) | (len_off << 16) |
                                     ((uint32_t)g->instance << 24) | ((uint32_t)g->hclass << 28));
    bus_write(bus, addr + 0x14u, (uint32_t)g->len_base | ((uint32_t)g->len_mask << 8) |
                                     ((uint32_t)g->len_shift << 16) |
                                     ((uint32_t)g->len_scale << 20));
    entry++;
  }
  for (; entry < MI_PG_ENTRIES; entry++) {
    uint32_t addr = base + 32u * (uint32_t)entry;

    bus_write(bus, addr + 0x00u, 0);
    bus_write(bus, addr + 0x04u, 0);
    bus_write(bus, addr + 0x08u, 0);
    bus_write(bus, addr + 0x0Cu, 0);
    bus_write(bus, addr + 0x10u, 0);
    bus_write(bus, addr + 0x14u, 0);
  }

  /* container map */
  memset(cmap, 0, sizeof(cmap));
  for (i = 0; i < runs; i++) {
    const map_run_t *r = &map[i];

    for (w = 0; w < r->words && r->container + w < MI_CONTS; w++) {
      cmap[r->container + w] = cmap_word(r->instance, r->first_word + w, r->byte_mask);
    }
  }
  for (i = 0; i < MI_CONTS; i++) {
    bus_write(bus, base + MI_BNK_CMAP + 4u * (uint32_t)i, cmap[i]);
  }

  /* parser registers */
  state_offsets(MI_DRV_ST_ETH, &key_off, &len_off);
  bus_write(bus, base + MI_BNK_PRS_INIT, MI_DRV_ST_ETH | (key_off << 8) | (len_off << 16));
  bus_write(bus, base + MI_BNK_SHIM_PORT, shim_port);
  bus_write(bus, base + MI_BNK_SHIM_DSCP,
            (uint32_t)(dscp_value & 0x3Fu) | ((uint32_t)(dscp_mask & 0x3Fu) << 8));
}

void mi_drv_default_parse(const mi_drv_bus_t *bus, int bank, uint16_t shim_port,
                          uint8_t dscp_value, uint8_t dscp_mask)
{
  write_parse(bus, bank, default_graph, GRAPH_ENTRIES, default_map, DEFAULT_RUNS, shim_port,
              dscp_value, dscp_mask);
}

void mi_drv_reduced_parse(const mi_drv_bus_t *bus, int bank, uint16_t shim_port,
                          uint8_t dscp_value, uint8_t dscp_mask)
{
  write_parse(bus, bank, reduced_graph, REDUCED_ENTRIES, reduced_map, REDUCED_RUNS, shim_port,
              dscp_value, dscp_mask);
}

void mi_drv_bank_switch(const mi_drv_bus_t *bus)
{
  bus_write(bus, MI_REG_BANK_SWITCH, 1u);
}

/* ========================================================================= */
/* Stage programming                                                         */
/* ========================================================================= */

uint32_t mi_drv_opnd(int kind, int index)
{
  return ((uint32_t)(kind & 3) << 7) | (uint32_t)(index & 0x7F);
}

uint32_t mi_drv_op(int code, int dst, uint32_t a, uint32_t b, int pred)
{
  return (uint32_t)(code & 0xF) | ((uint32_t)(dst & 0x3F) << 4) | ((a & 0x1FFu) << 10) |
         ((b & 0x1FFu) << 19) | ((uint32_t)(pred & 0xF) << 28);
}

uint64_t mi_drv_sal_instr(uint32_t cmp_opnd, int cmp, uint32_t lo_opnd, int lo_true,
                          int lo_false, uint32_t hi_opnd, int hi_true, int hi_false,
                          int out_sel)
{
  return (uint64_t)(cmp_opnd & 0x1FFu) | ((uint64_t)(cmp & 7) << 9) |
         ((uint64_t)(lo_opnd & 0x1FFu) << 12) | ((uint64_t)(lo_true & 7) << 21) |
         ((uint64_t)(lo_false & 7) << 24) | ((uint64_t)(hi_opnd & 0x1FFu) << 27) |
         ((uint64_t)(hi_true & 7) << 36) | ((uint64_t)(hi_false & 7) << 39) |
         ((uint64_t)(out_sel & 3) << 42);
}

static void table_command(const mi_drv_bus_t *bus, int write, int table, int stage,
                          uint32_t index)
{
  bus_write(bus, MI_REG_TBL_INDEX, index);
  bus_write(bus, MI_REG_TBL_CMD, (uint32_t)(write & 1) | ((uint32_t)(table & 0xF) << 4) |
                                     ((uint32_t)(stage & 7) << 8));
}

void mi_drv_table_write(const mi_drv_bus_t *bus, int table, int stage, uint32_t index,
                        const uint32_t *words, int count)
{
  int i;

  for (i = 0; i < count && i < MI_TBL_WORDS; i++) {
    bus_write(bus, MI_REG_TBL_WDATA + 4u * (uint32_t)i, words[i]);
  }
  table_command(bus, 1, table, stage, index);
}

void mi_drv_table_read(const mi_drv_bus_t *bus, int table, int stage, uint32_t index)
{
  table_command(bus, 0, table, stage, index);
}

static uint32_t stage_base(int stage)
{
  return MI_REG_STAGE_BASE + MI_REG_STAGE_STRIDE * (uint32_t)stage;
}

void mi_drv_stage_enable(const mi_drv_bus_t *bus, int stage, int enable)
{
  bus_write(bus, stage_base(stage) + MI_STG_CTRL, enable ? 1u : 0u);
}

static uint32_t key_select(const uint8_t sel[4])
{
  return (uint32_t)(sel[0] & 0x7Fu) | ((uint32_t)(sel[1] & 0x7Fu) << 8) |
         ((uint32_t)(sel[2] & 0x7Fu) << 16) | ((uint32_t)(sel[3] & 0x7Fu) << 24);
}

void mi_drv_stage_keys(const mi_drv_bus_t *bus, int stage, const uint8_t em_sel[4],
                       const uint32_t em_mask[4], const uint8_t tcm_sel[4],
                       const uint32_t tcm_mask[4])
{
  uint32_t base = stage_base(stage);
  int      k;

  bus_write(bus, base + MI_STG_EM_KEY_SEL, key_select(em_sel));
  bus_write(bus, base + MI_STG_TCM_KEY_SEL, key_select(tcm_sel));
  for (k = 0; k < 4; k++) {
    bus_write(bus, base + MI_STG_EM_KEY_MASK + 4u * (uint32_t)k, em_mask[k]);
    bus_write(bus, base + MI_STG_TCM_KEY_MASK + 4u * (uint32_t)k, tcm_mask[k]);
  }
}

void mi_drv_stage_default(const mi_drv_bus_t *bus, int stage, int action, const uint32_t data[4])
{
  uint32_t base = stage_base(stage);
  int      k;

  bus_write(bus, base + MI_STG_DEFAULT_ACTION, (uint32_t)action & 0x1Fu);
  for (k = 0; k < 4; k++) {
    bus_write(bus, base + MI_STG_DEFAULT_DATA + 4u * (uint32_t)k, data[k]);
  }
}

void mi_drv_stage_sal_ctrl(const mi_drv_bus_t *bus, int stage, int index_word, int out_cont,
                           int out_enable, int pred_bit, int pred_enable)
{
  bus_write(bus, stage_base(stage) + MI_STG_SAL_CTRL,
            ((uint32_t)index_word & 0x7Fu) | (((uint32_t)out_cont & 0x3Fu) << 16) |
                ((uint32_t)(out_enable != 0) << 22) | (((uint32_t)pred_bit & 7u) << 24) |
                ((uint32_t)(pred_enable != 0) << 27));
}

void mi_drv_stage_sal_instr(const mi_drv_bus_t *bus, int stage, int number, uint64_t instr)
{
  uint32_t addr = stage_base(stage) + MI_STG_SAL_INSTR + 8u * ((uint32_t)number & 7u);

  bus_write(bus, addr, (uint32_t)instr);
  bus_write(bus, addr + 4u, (uint32_t)(instr >> 32) & 0xFFFu);
}

void mi_drv_program(const mi_drv_bus_t *bus, int stage, int program, const uint32_t ops[16],
                    int sal_enable, int sal_instr)
{
  uint32_t words[MI_TBL_WORDS];
  int      i;

  memset(words, 0, sizeof(words));
  for (i = 0; i < MI_OPS; i++) {
    words[i] = ops[i];
  }
  words[16] = ((uint32_t)(sal_enable != 0) << 3) | ((uint32_t)sal_instr & 7u);
  mi_drv_table_write(bus, MI_DRV_TBL_PROG, stage, (uint32_t)program, words, MI_TBL_WORDS);
}

void mi_drv_tcam(const mi_drv_bus_t *bus, int stage, int entry, const uint32_t value[4],
                 const uint32_t mask[4], int valid, int action, const uint32_t data[4])
{
  uint32_t words[9];
  int      k;

  /* The entry is invalid while its result changes, so no frame pairs a
   * new value with an old result or the reverse. */
  memset(words, 0, sizeof(words));
  mi_drv_table_write(bus, MI_DRV_TBL_TCAM, stage, (uint32_t)entry, words, 9);
  for (k = 0; k < 4; k++) {
    words[k] = data[k];
  }
  words[4] = (uint32_t)action & 0x1Fu;
  mi_drv_table_write(bus, MI_DRV_TBL_RESULT, stage, (uint32_t)entry, words, 5);

  for (k = 0; k < 4; k++) {
    words[k]     = value[k];
    words[4 + k] = mask[k];
  }
  words[8] = valid ? 0x80000000u : 0u;
  mi_drv_table_write(bus, MI_DRV_TBL_TCAM, stage, (uint32_t)entry, words, 9);
}

/* ========================================================================= */
/* Sink ports                                                                */
/* ========================================================================= */

void mi_drv_sink_ports(const mi_drv_bus_t *bus, uint8_t ports)
{
  bus_write(bus, MI_REG_SINK_PORTS, ports);
}

/* ========================================================================= */
/* Telemetry source                                                          */
/* ========================================================================= */

#define SOURCE_BYTES 12

static void word_change(uint64_t *sum, uint32_t old_word, uint32_t new_word)
{
  if (old_word != new_word) {
    *sum += (~old_word & 0xFFFFu) + new_word;
  }
}

/* RFC 1624 equation 3 on the field, with the zero rules of UDP */
static void checksum_update(uint8_t *field, uint64_t sum, int udp)
{
  uint32_t old = mi_be16(field);
  uint32_t result;

  if (sum == 0 || (udp && old == 0)) {
    return;
  }
  result = ~mi_cksum_fold((~old & 0xFFFFu) + sum) & 0xFFFFu;
  if (udp && result == 0) {
    result = 0xFFFFu;
  }
  mi_put_be16(field, (uint16_t)result);
}

/* Offsets of the outer IP header and the carrier, or -1 */
static int source_carrier(const uint8_t *in, int len, int *ip_off, int *ip6, int *udp)
{
  int      off   = 14;
  uint32_t etype;
  uint32_t next;
  int      tags;
  int      ext;

  if (len < 14) {
    return -1;
  }
  etype = mi_be16(&in[12]);
  for (tags = 0; tags < 2 && (etype == 0x8100u || etype == 0x88A8u) && off + 4 <= len; tags++) {
    etype = mi_be16(&in[off + 2]);
    off += 4;
  }
  *ip_off = off;
  if (etype == 0x0800u && off + 20 <= len) {
    *ip6 = 0;
    if ((mi_be16(&in[off + 6]) & 0x1FFFu) != 0) {
      return -1;
    }
    next = in[off + 9];
    off += 4 * (in[off] & 0xF);
  } else if (etype == 0x86DDu && off + 40 <= len) {
    *ip6 = 1;
    next = in[off + 6];
    off += 40;
    for (ext = 0; ext < 2 && (next == 0 || next == 43 || next == 60) && off + 8 <= len; ext++) {
      next = in[off];
      off += 8 + 8 * in[off + 1];
    }
  } else {
    return -1;
  }
  if (next != 17 && next != 6) {
    return -1;
  }
  *udp = next == 17;
  if (off + (*udp ? 8 : 20) > len) {
    return -1;
  }
  return off;
}

int mi_drv_source_frame(const mi_drv_source_t *source, const uint8_t *in, int len, uint8_t *out)
{
  uint32_t words[6];
  uint64_t ip_sum = 0;
  uint64_t l4_sum = 0;
  uint32_t next;
  uint32_t old_word;
  int      ip_off;
  int      ip6;
  int      udp;
  int      carrier = source_carrier(in, len, &ip_off, &ip6, &udp);
  int      at;
  int      i;

  if (carrier < 0) {
    return -1;
  }
  at = carrier + (udp ? 8 : 4 * (in[carrier + 12] >> 4));
  if (at > len) {
    return -1;
  }

  /* carrier field and next */
  memmove(out, in, (size_t)at);
  memmove(&out[at + SOURCE_BYTES], &in[at], (size_t)(len - at));
  if (udp) {
    next = mi_be16(&out[carrier + 2]);
    mi_put_be16(&out[carrier + 2], source->shim_port);
    word_change(&l4_sum, next, source->shim_port);
  } else if (ip6) {
    old_word = mi_be16(&out[ip_off]);
    next     = (old_word >> 6) & 0x3Fu;
    mi_put_be16(&out[ip_off],
                (uint16_t)((old_word & ~0x0FC0u) | ((source->shim_dscp & 0x3Fu) << 6)));
  } else {
    old_word = mi_be16(&out[ip_off]);
    next     = (old_word >> 2) & 0x3Fu;
    mi_put_be16(&out[ip_off],
                (uint16_t)((old_word & ~0x00FCu) | ((source->shim_dscp & 0x3Fu) << 2)));
    word_change(&ip_sum, old_word, mi_be16(&out[ip_off]));
  }

  /* shim and telemetry header */
  words[0] = (1u << 28) | (3u << 16) | next;
  words[1] = (1u << 28) | ((uint32_t)mi_bitmap_words(source->bitmap) << 8) | source->rhc;
  words[2] = ((uint32_t)source->bitmap << 16) | source->domain;
  for (i = 0; i < 3; i++) {
    mi_put_be32(&out[at + 4 * i], words[i]);
    l4_sum += (words[i] >> 16) + (words[i] & 0xFFFFu);
  }

  /* lengths, the UDP one also in its pseudo-header */
  if (ip6) {
    old_word = mi_be16(&out[ip_off + 4]);
    mi_put_be16(&out[ip_off + 4], (uint16_t)(old_word + SOURCE_BYTES));
    if (!udp) {
      word_change(&l4_sum, old_word, (old_word + SOURCE_BYTES) & 0xFFFFu);
    }
  } else {
    old_word = mi_be16(&out[ip_off + 2]);
    mi_put_be16(&out[ip_off + 2], (uint16_t)(old_word + SOURCE_BYTES));
    word_change(&ip_sum, old_word, (old_word + SOURCE_BYTES) & 0xFFFFu);
    if (!udp) {
      word_change(&l4_sum, old_word, (old_word + SOURCE_BYTES) & 0xFFFFu);
    }
  }
  if (udp) {
    old_word = mi_be16(&out[carrier + 4]);
    mi_put_be16(&out[carrier + 4], (uint16_t)(old_word + SOURCE_BYTES));
    word_change(&l4_sum, old_word, (old_word + SOURCE_BYTES) & 0xFFFFu);
    word_change(&l4_sum, old_word, (old_word + SOURCE_BYTES) & 0xFFFFu);
  }

  /* checksums */
  if (!ip6) {
    checksum_update(&out[ip_off + 10], ip_sum, 0);
  }
  checksum_update(&out[carrier + (udp ? 6 : 16)], l4_sum, udp);
  return len + SOURCE_BYTES;
}

/* ========================================================================= */
/* Exact-match cuckoo insert                                                 */
/* ========================================================================= */

#define SEARCH_NODES 4096

typedef struct {
  uint32_t key[4];
  uint32_t data[4];
  uint32_t action;
  int      valid;
} em_slot_t;

typedef struct {
  int bank;
  int row;
  int way;
  int parent;
} search_node_t;

static em_slot_t     em_shadow[MI_STAGES][MI_EM_BANKS][MI_EM_ROWS][MI_EM_WAYS];
static search_node_t search[SEARCH_NODES];
static uint8_t       row_seen[MI_EM_BANKS][MI_EM_ROWS];

static const uint32_t em_poly[MI_EM_BANKS] = {MI_EM_POLY0, MI_EM_POLY1};

void mi_drv_em_clear(void)
{
  memset(em_shadow, 0, sizeof(em_shadow));
}

int mi_drv_em_count(int stage)
{
  int count = 0;
  int b;
  int r;
  int w;

  for (b = 0; b < MI_EM_BANKS; b++) {
    for (r = 0; r < MI_EM_ROWS; r++) {
      for (w = 0; w < MI_EM_WAYS; w++) {
        count += em_shadow[stage][b][r][w].valid;
      }
    }
  }
  return count;
}

static int em_row(int bank, const uint32_t key[4])
{
  return (int)(mi_crc32_key(em_poly[bank], key) & (MI_EM_ROWS - 1u));
}

static void em_write(const mi_drv_bus_t *bus, int stage, int bank, int row, int way,
                     const em_slot_t *slot)
{
  uint32_t words[9];
  int      k;

  for (k = 0; k < 4; k++) {
    words[k]     = slot->valid ? slot->key[k] : 0u;
    words[4 + k] = slot->valid ? slot->data[k] : 0u;
  }
  words[8] = slot->valid ? (0x80000000u | (slot->action & 0x1Fu)) : 0u;
  mi_drv_table_write(bus, MI_DRV_TBL_EM, stage, ((uint32_t)bank << 16) | ((uint32_t)row << 7) |
                                                    (uint32_t)way,
                     words, 9);
  em_shadow[stage][bank][row][way] = *slot;
}

static int key_equal(const uint32_t a[4], const uint32_t b[4])
{
  return a[0] == b[0] && a[1] == b[1] && a[2] == b[2] && a[3] == b[3];
}

static int free_way(int stage, int bank, int row)
{
  int w;

  for (w = 0; w < MI_EM_WAYS; w++) {
    if (!em_shadow[stage][bank][row][w].valid) {
      return w;
    }
  }
  return -1;
}

/* Moves the occupant of a slot to a free way of its other row: the copy
 * is written before the old way is cleared. */
static void em_move(const mi_drv_bus_t *bus, int stage, const search_node_t *from, int to_row,
                    int to_way)
{
  em_slot_t moved = em_shadow[stage][from->bank][from->row][from->way];
  em_slot_t empty;

  memset(&empty, 0, sizeof(empty));
  em_write(bus, stage, 1 - from->bank, to_row, to_way, &moved);
  em_write(bus, stage, from->bank, from->row, from->way, &empty);
}

int mi_drv_em_insert(const mi_drv_bus_t *bus, int stage, const uint32_t key[4], int action,
                     const uint32_t data[4])
{
  em_slot_t slot;
  int       rows[MI_EM_BANKS];
  int       head  = 0;
  int       tail  = 0;
  int       moves = 0;
  int       b;
  int       w;
  int       k;

  if (stage < 0 || stage >= MI_STAGES) {
    return -1;
  }
  for (k = 0; k < 4; k++) {
    slot.key[k]  = key[k];
    slot.data[k] = data[k];
  }
  slot.action = (uint32_t)action & 0x1Fu;
  slot.valid  = 1;
  for (b = 0; b < MI_EM_BANKS; b++) {
    rows[b] = em_row(b, key);
  }

  /* present already: rewrite in place */
  for (b = 0; b < MI_EM_BANKS; b++) {
    for (w = 0; w < MI_EM_WAYS; w++) {
      const em_slot_t *s = &em_shadow[stage][b][rows[b]][w];

      if (s->valid && key_equal(s->key, key)) {
        em_write(bus, stage, b, rows[b], w, &slot);
        return 0;
      }
    }
  }

  /* free way in either row */
  for (b = 0; b < MI_EM_BANKS; b++) {
    w = free_way(stage, b, rows[b]);
    if (w >= 0) {
      em_write(bus, stage, b, rows[b], w, &slot);
      return 0;
    }
  }

  /* breadth-first search for the shortest chain of moves */
  memset(row_seen, 0, sizeof(row_seen));
  for (b = 0; b < MI_EM_BANKS; b++) {
    row_seen[b][rows[b]] = 1;
    for (w = 0; w < MI_EM_WAYS; w++) {
      search[tail].bank   = b;
      search[tail].row    = rows[b];
      search[tail].way    = w;
      search[tail].parent = -1;
      tail++;
    }
  }
  while (head < tail) {
    const search_node_t *node     = &search[head];
    int                  alt_bank = 1 - node->bank;
    int                  alt_row  = em_row(alt_bank, em_shadow[stage][node->bank][node->row][node->way].key);
    int                  alt_way  = free_way(stage, alt_bank, alt_row);

    if (alt_way >= 0) {
      int n    = head;
      int root = head;

      /* walk back from the free way to the new key's row */
      while (n >= 0) {
        em_move(bus, stage, &search[n], alt_row, alt_way);
        alt_row = search[n].row;
        alt_way = search[n].way;
        root    = n;
        n       = search[n].parent;
        moves++;
      }
      em_write(bus, stage, search[root].bank, search[root].row, search[root].way, &slot);
      return moves;
    }
    if (!row_seen[alt_bank][alt_row] && tail + MI_EM_WAYS <= SEARCH_NODES) {
      row_seen[alt_bank][alt_row] = 1;
      for (w = 0; w < MI_EM_WAYS; w++) {
        search[tail].bank   = alt_bank;
        search[tail].row    = alt_row;
        search[tail].way    = w;
        search[tail].parent = head;
        tail++;
      }
    }
    head++;
  }
  return -1;
}

int mi_drv_em_delete(const mi_drv_bus_t *bus, int stage, const uint32_t key[4])
{
  em_slot_t empty;
  int       b;
  int       w;

  if (stage < 0 || stage >= MI_STAGES) {
    return -1;
  }
  memset(&empty, 0, sizeof(empty));
  for (b = 0; b < MI_EM_BANKS; b++) {
    int row = em_row(b, key);

    for (w = 0; w < MI_EM_WAYS; w++) {
      const em_slot_t *s = &em_shadow[stage][b][row][w];

      if (s->valid && key_equal(s->key, key)) {
        em_write(bus, stage, b, row, w, &empty);
        return 0;
      }
    }
  }
  return -1;
}
