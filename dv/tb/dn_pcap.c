/* ----------------------------------------------------------------------------
 * dn_pcap.c
 * Binary pcap writer called from the stream models
 * ----------------------------------------------------------------------------
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

/* Some simulators build this file as C++, so keep the DPI names unmangled. */
#ifdef __cplusplus
extern "C" {
#endif

#define DN_PCAP_FILES      16
#define DN_PCAP_SNAPLEN    65535u
#define DN_PCAP_ETHERNET   1u

typedef struct {
  FILE          *file;
  unsigned char  frame[DN_PCAP_SNAPLEN];
  uint32_t       length;
} dn_pcap_t;

static dn_pcap_t *dn_pcap_table[DN_PCAP_FILES];

/* little-endian fields */
static void put32(FILE *file, uint32_t value)
{
  unsigned char bytes[4];
  bytes[0] = (unsigned char)(value);
  bytes[1] = (unsigned char)(value >> 8);
  bytes[2] = (unsigned char)(value >> 16);
  bytes[3] = (unsigned char)(value >> 24);
  fwrite(bytes, 1, 4, file);
}

static void put16(FILE *file, uint16_t value)
{
  unsigned char bytes[2];
  bytes[0] = (unsigned char)(value);
  bytes[1] = (unsigned char)(value >> 8);
  fwrite(bytes, 1, 2, file);
}

int dn_pcap_open(const char *path)
{
  int handle;
  dn_pcap_t *pcap;

  for (handle = 0; handle < DN_PCAP_FILES; handle++) {
    if (dn_pcap_table[handle] == NULL) {
      break;
    }
  }
  if (handle == DN_PCAP_FILES) {
    return -1;
  }

  pcap = (dn_pcap_t *)calloc(1, sizeof(dn_pcap_t));
  if (pcap == NULL) {
    return -1;
  }
  pcap->file = fopen(path, "wb");
  if (pcap->file == NULL) {
    free(pcap);
    return -1;
  }

  /* global header, microsecond timestamps */
  put32(pcap->file, 0xa1b2c3d4u);
  put16(pcap->file, 2);
  put16(pcap->file, 4);
  put32(pcap->file, 0);
  put32(pcap->file, 0);
  put32(pcap->file, DN_PCAP_SNAPLEN);
  put32(pcap->file, DN_PCAP_ETHERNET);

  dn_pcap_table[handle] = pcap;
  return handle;
}

static dn_pcap_t *lookup(int handle)
{
  if (handle < 0 || handle >= DN_PCAP_FILES) {
    return NULL;
  }
  return dn_pcap_table[handle];
}

int dn_pcap_byte(int handle, int value)
{
  dn_pcap_t *pcap = lookup(handle);
  if (pcap == NULL || pcap->length >= DN_PCAP_SNAPLEN) {
    return -1;
  }
  pcap->frame[pcap->length++] = (unsigned char)value;
  return 0;
}

int dn_pcap_frame(int handle, int seconds, int microseconds)
{
  dn_pcap_t *pcap = lookup(handle);
  if (pcap == NULL) {
    return -1;
  }
  put32(pcap->file, (uint32_t)seconds);
  put32(pcap->file, (uint32_t)microseconds);
  put32(pcap->file, pcap->length);
  put32(pcap->file, pcap->length);
  fwrite(pcap->frame, 1, pcap->length, pcap->file);
  pcap->length = 0;
  return ferror(pcap->file) ? -1 : 0;
}

int dn_pcap_close(int handle)
{
  int status;
  dn_pcap_t *pcap = lookup(handle);
  if (pcap == NULL) {
    return -1;
  }
  status = fclose(pcap->file);
  free(pcap);
  dn_pcap_table[handle] = NULL;
  return status;
}

#ifdef __cplusplus
}
#endif
