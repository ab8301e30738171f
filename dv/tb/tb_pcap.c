/* ------------------------------------------------------------------------- */
/* tb_pcap.c : pcap and frame list access for the testbench                  */
/* ------------------------------------------------------------------------- */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Imported by the testbench over DPI-C */
#ifdef __cplusplus
extern "C" {
#endif

/* ========================================================================= */
/* Input frames                                                              */
/* ========================================================================= */

#define TB_MAX_FRAMES   65536
#define TB_MAX_FILES    4
#define TB_MAX_KEYS     64
#define TB_GLOBAL_KEYS  512
#define TB_KEY_CHARS    32
#define PCAP_MAGIC_US   0xA1B2C3D4u
#define PCAP_MAGIC_NS   0xA1B23C4Du
#define PCAP_LINK_ETH   1

typedef struct {
  int      len;
  uint8_t *bytes;
  int      keys;
  char     key[TB_MAX_KEYS][TB_KEY_CHARS];
  long long value[TB_MAX_KEYS];
} tb_in_frame_t;

typedef struct {
  int       keys;
  char      key[TB_GLOBAL_KEYS][TB_KEY_CHARS];
  long long value[TB_GLOBAL_KEYS];
} tb_global_t;

static tb_in_frame_t in_frames[TB_MAX_FRAMES];
static int           in_count;
static tb_global_t   in_global;

static uint32_t get32(const uint8_t *p, int swap) {
  uint32_t v = (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) |
               ((uint32_t)p[3] << 24);
  if (swap) {
    v = (v >> 24) | ((v >> 8) & 0xFF00u) | ((v << 8) & 0xFF0000u) | (v << 24);
  }
  return v;
}

static void free_frames(void) {
  for (int i = 0; i < in_count; i++) {
    free(in_frames[i].bytes);
  }
  memset(in_frames, 0, sizeof(in_frames));
  memset(&in_global, 0, sizeof(in_global));
  in_count = 0;
}

/* Returns -1 when the table is full or the key too long, so no setting is
 * lost without notice */
static int add_key(int *keys, char (*key)[TB_KEY_CHARS], long long *value, int capacity,
                   const char *name, long long number) {
  for (int k = 0; k < *keys; k++) {
    if (strcmp(key[k], name) == 0) {
      value[k] = number;
      return 0;
    }
  }
  if (*keys >= capacity || strlen(name) >= TB_KEY_CHARS) {
    fprintf(stderr, "ERROR: side file key %s does not fit\n", name);
    return -1;
  }
  snprintf(key[*keys], TB_KEY_CHARS, "%s", name);
  value[*keys] = number;
  (*keys)++;
  return 0;
}

static long long find_key(int keys, const char (*key)[TB_KEY_CHARS], const long long *value,
                          const char *name, long long fallback) {
  for (int k = 0; k < keys; k++) {
    if (strcmp(key[k], name) == 0) {
      return value[k];
    }
  }
  return fallback;
}

/* Side file: lines "global key=value ..." or "<index> key=value ..." */
static int read_meta(const char *path) {
  FILE *file = fopen(path, "r");
  char  line[32768];
  if (file == NULL) {
    return 0;
  }
  while (fgets(line, sizeof(line), file) != NULL) {
    char *save = NULL;
    char *token;
    int  *keys;
    char (*key)[TB_KEY_CHARS];
    long long *value;
    int        capacity;
    if (strchr(line, '\n') == NULL && !feof(file)) {
      fprintf(stderr, "ERROR: side file line longer than %d characters\n", (int)sizeof(line));
      fclose(file);
      return -1;
    }
    token = strtok_r(line, " \t\r\n", &save);
    if (token == NULL || token[0] == '#') {
      continue;
    }
    if (strcmp(token, "global") == 0) {
      keys     = &in_global.keys;
      key      = in_global.key;
      value    = in_global.value;
      capacity = TB_GLOBAL_KEYS;
    } else {
      int index = atoi(token);
      if (index < 0 || index >= in_count) {
        fclose(file);
        return -1;
      }
      keys     = &in_frames[index].keys;
      key      = in_frames[index].key;
      value    = in_frames[index].value;
      capacity = TB_MAX_KEYS;
    }
    while ((token = strtok_r(NULL, " \t\r\n", &save)) != NULL) {
      char *equal = strchr(token, '=');
      if (equal == NULL) {
        fclose(file);
        return -1;
      }
      *equal = '\0';
      if (add_key(keys, key, value, capacity, token, strtoll(equal + 1, NULL, 0)) != 0) {
        fclose(file);
        return -1;
      }
    }
  }
  fclose(file);
  return 0;
}

/* Returns the number of frames, or -1 when the file or its side file is bad */
int tb_pcap_read(const char *path) {
  FILE   *file = fopen(path, "rb");
  uint8_t header[24];
  uint8_t record[16];
  char    meta_path[1024];
  int     swap;
  free_frames();
  if (file == NULL) {
    return -1;
  }
  if (fread(header, 1, 24, file) != 24) {
    fclose(file);
    return -1;
  }
  if (get32(header, 0) == PCAP_MAGIC_US || get32(header, 0) == PCAP_MAGIC_NS) {
    swap = 0;
  } else if (get32(header, 1) == PCAP_MAGIC_US || get32(header, 1) == PCAP_MAGIC_NS) {
    swap = 1;
  } else {
    fclose(file);
    return -1;
  }
  if (get32(header + 20, swap) != PCAP_LINK_ETH) {
    fclose(file);
    return -1;
  }
  while (fread(record, 1, 16, file) == 16) {
    uint32_t caplen = get32(record + 8, swap);
    if (in_count == TB_MAX_FRAMES || caplen > 65535) {
      fclose(file);
      return -1;
    }
    in_frames[in_count].bytes = (uint8_t *)malloc(caplen ? caplen : 1);
    in_frames[in_count].len = (int)caplen;
    if (fread(in_frames[in_count].bytes, 1, caplen, file) != caplen) {
      fclose(file);
      return -1;
    }
    in_count++;
  }
  fclose(file);
  snprintf(meta_path, sizeof(meta_path), "%s.meta", path);
  if (read_meta(meta_path) != 0) {
    return -1;
  }
  return in_count;
}

int tb_pcap_len(int index) {
  return (index >= 0 && index < in_count) ? in_frames[index].len : 0;
}

int tb_pcap_byte(int index, int offset) {
  if (index < 0 || index >= in_count || offset < 0 || offset >= in_frames[index].len) {
    return 0;
  }
  return in_frames[index].bytes[offset];
}

/* Side-file value of a frame (index -1 for the global line) */
long long tb_meta(int index, const char *key, long long fallback) {
  if (index == -1) {
    return find_key(in_global.keys, in_global.key, in_global.value, key, fallback);
  }
  if (index >= 0 && index < in_count) {
    return find_key(in_frames[index].keys, in_frames[index].key, in_frames[index].value, key,
                    fallback);
  }
  return fallback;
}

/* ========================================================================= */
/* Output captures                                                           */
/* ========================================================================= */

static FILE   *out_file[TB_MAX_FILES];
static uint8_t out_bytes[TB_MAX_FILES][65536];
static int     out_len[TB_MAX_FILES];

static void put32(uint8_t *p, uint32_t v) {
  p[0] = (uint8_t)v;
  p[1] = (uint8_t)(v >> 8);
  p[2] = (uint8_t)(v >> 16);
  p[3] = (uint8_t)(v >> 24);
}

int tb_pcap_write_open(int handle, const char *path) {
  uint8_t header[24];
  if (handle < 0 || handle >= TB_MAX_FILES) {
    return -1;
  }
  out_file[handle] = fopen(path, "wb");
  if (out_file[handle] == NULL) {
    return -1;
  }
  memset(header, 0, sizeof(header));
  put32(header, PCAP_MAGIC_NS);
  header[4] = 2;
  header[6] = 4;
  put32(header + 16, 65535);
  put32(header + 20, PCAP_LINK_ETH);
  out_len[handle] = 0;
  return fwrite(header, 1, 24, out_file[handle]) == 24 ? 0 : -1;
}

void tb_pcap_write_byte(int handle, int value) {
  if (handle >= 0 && handle < TB_MAX_FILES && out_len[handle] < 65536) {
    out_bytes[handle][out_len[handle]++] = (uint8_t)value;
  }
}

int tb_pcap_write_end(int handle, long long time_ns) {
  uint8_t record[16];
  int     status;
  if (handle < 0 || handle >= TB_MAX_FILES || out_file[handle] == NULL) {
    return -1;
  }
  put32(record, (uint32_t)(time_ns / 1000000000LL));
  put32(record + 4, (uint32_t)(time_ns % 1000000000LL));
  put32(record + 8, (uint32_t)out_len[handle]);
  put32(record + 12, (uint32_t)out_len[handle]);
  status = fwrite(record, 1, 16, out_file[handle]) == 16 ? 0 : -1;
  if (fwrite(out_bytes[handle], 1, out_len[handle], out_file[handle]) != (size_t)out_len[handle]) {
    status = -1;
  }
  out_len[handle] = 0;
  return status;
}

int tb_pcap_write_close(int handle) {
  int status;
  if (handle < 0 || handle >= TB_MAX_FILES || out_file[handle] == NULL) {
    return -1;
  }
  status = fclose(out_file[handle]) == 0 ? 0 : -1;
  out_file[handle] = NULL;
  return status;
}

#ifdef __cplusplus
}
#endif
