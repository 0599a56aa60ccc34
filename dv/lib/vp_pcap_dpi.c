#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

// verilator compiles this file as c++
#ifdef __cplusplus
extern "C" {
#endif

#define VP_PCAP_MAX_TAPS 8
#define VP_PCAP_MAX_FRAME 2048
#define VP_PREAMBLE_LEN 7
#define VP_MIN_FRAME 64
#define VP_MAX_FRAME 1522
#define VP_MIN_GAP 12

enum {
  VP_PCAP_IDLE = 0,
  VP_PCAP_FRAME_OK = 1,
  VP_PCAP_ERROR = -1
};

struct vp_pcap_tap {
  FILE *file;
  int in_frame;
  int error_in_frame;
  long long start_ps;
  unsigned octets;
  unsigned char buffer[VP_PCAP_MAX_FRAME];
  long long gap;
  long long frames;
  long long errors;
  int last_type;
  unsigned last_length;
  unsigned char last_frame[VP_PCAP_MAX_FRAME];
  char message[256];
};

static struct vp_pcap_tap taps[VP_PCAP_MAX_TAPS];

static void put32(FILE *f, uint32_t v) {
  unsigned char b[4] = {(unsigned char)v, (unsigned char)(v >> 8), (unsigned char)(v >> 16),
                        (unsigned char)(v >> 24)};
  fwrite(b, 1, 4, f);
}

static void put16(FILE *f, uint16_t v) {
  unsigned char b[2] = {(unsigned char)v, (unsigned char)(v >> 8)};
  fwrite(b, 1, 2, f);
}

static struct vp_pcap_tap *tap_of(int handle) {
  if (handle < 0 || handle >= VP_PCAP_MAX_TAPS || !taps[handle].file) return NULL;
  return &taps[handle];
}

int vp_pcap_open(const char *path) {
  for (int h = 0; h < VP_PCAP_MAX_TAPS; h++) {
    if (taps[h].file) continue;
    memset(&taps[h], 0, sizeof(taps[h]));
    taps[h].file = fopen(path, "wb");
    if (!taps[h].file) return -1;
    // nanosecond pcap, link type ethernet
    put32(taps[h].file, 0xa1b23c4d);
    put16(taps[h].file, 2);
    put16(taps[h].file, 4);
    put32(taps[h].file, 0);
    put32(taps[h].file, 0);
    put32(taps[h].file, 65535);
    put32(taps[h].file, 1);
    taps[h].gap = VP_MIN_GAP;
    taps[h].last_type = -1;
    return h;
  }
  return -1;
}

static int fail(struct vp_pcap_tap *t, const char *text) {
  snprintf(t->message, sizeof(t->message), "frame %lld: %s", t->frames + t->errors + 1, text);
  t->errors++;
  return VP_PCAP_ERROR;
}

static int finish_frame(struct vp_pcap_tap *t) {
  unsigned n = t->octets;
  unsigned char *b = t->buffer;
  unsigned pre = 0;
  char text[160];

  if (t->error_in_frame) return fail(t, "transmit error octet inside the frame");
  while (pre < n && b[pre] == 0x55) pre++;
  if (pre != VP_PREAMBLE_LEN || pre >= n || b[pre] != 0xd5) {
    snprintf(text, sizeof(text), "%u preamble octets and 0x%02x where the sfd belongs", pre,
             pre < n ? b[pre] : 0);
    return fail(t, text);
  }

  // frame from the destination address to the fcs
  b += pre + 1;
  n -= pre + 1;
  if (n < VP_MIN_FRAME || n > VP_MAX_FRAME) {
    snprintf(text, sizeof(text), "length %u outside %d to %d", n, VP_MIN_FRAME, VP_MAX_FRAME);
    return fail(t, text);
  }
  uint32_t fcs = (uint32_t)b[n - 4] | ((uint32_t)b[n - 3] << 8) | ((uint32_t)b[n - 2] << 16) |
                 ((uint32_t)b[n - 1] << 24);
  uint32_t crc = (uint32_t)crc32(0L, b, n - 4);
  if (fcs != crc) {
    snprintf(text, sizeof(text), "fcs 0x%08x, crc32 gives 0x%08x", fcs, crc);
    return fail(t, text);
  }

  t->last_type = (n > 14) ? (b[14] & 0x0f) : -1;
  t->last_length = n - 4;
  memcpy(t->last_frame, b, n - 4);
  long long ns = t->start_ps / 1000;
  put32(t->file, (uint32_t)(ns / 1000000000LL));
  put32(t->file, (uint32_t)(ns % 1000000000LL));
  put32(t->file, n - 4);
  put32(t->file, n - 4);
  fwrite(b, 1, n - 4, t->file);
  t->frames++;
  return VP_PCAP_FRAME_OK;
}

static int octet(struct vp_pcap_tap *t, long long time_ps, int data, int en, int er) {
  int status = VP_PCAP_IDLE;
  if (en) {
    if (!t->in_frame) {
      if (t->gap < VP_MIN_GAP) {
        char text[80];
        snprintf(text, sizeof(text), "gap of %lld octets before the frame", t->gap);
        status = fail(t, text);
      }
      t->in_frame = 1;
      t->error_in_frame = 0;
      t->octets = 0;
      t->start_ps = time_ps;
    }
    if (er) t->error_in_frame = 1;
    if (t->octets < VP_MAX_FRAME + 64) t->buffer[t->octets++] = (unsigned char)data;
  } else {
    if (t->in_frame) {
      t->in_frame = 0;
      t->gap = 0;
      status = finish_frame(t);
    }
    t->gap++;
  }
  return status;
}

// one gmii-16 word per reference cycle, octet 0 in the low byte goes first
int vp_pcap_word(int handle, long long time_ps, int data, int en, int er) {
  struct vp_pcap_tap *t = tap_of(handle);
  if (!t) return VP_PCAP_ERROR;
  int first = octet(t, time_ps, data & 0xff, en & 1, er & 1);
  int second = octet(t, time_ps, (data >> 8) & 0xff, (en >> 1) & 1, (er >> 1) & 1);
  if (first == VP_PCAP_ERROR || second == VP_PCAP_ERROR) return VP_PCAP_ERROR;
  return (first == VP_PCAP_FRAME_OK || second == VP_PCAP_FRAME_OK) ? VP_PCAP_FRAME_OK
                                                                   : VP_PCAP_IDLE;
}

const char *vp_pcap_message(int handle) {
  struct vp_pcap_tap *t = tap_of(handle);
  return t ? t->message : "no such capture";
}

int vp_pcap_last_type(int handle) {
  struct vp_pcap_tap *t = tap_of(handle);
  return t ? t->last_type : -1;
}

// octets of the last frame written, from the destination address, fcs removed
int vp_pcap_last_length(int handle) {
  struct vp_pcap_tap *t = tap_of(handle);
  return t ? (int)t->last_length : -1;
}

int vp_pcap_last_octet(int handle, int index) {
  struct vp_pcap_tap *t = tap_of(handle);
  if (!t || index < 0 || (unsigned)index >= t->last_length) return -1;
  return t->last_frame[index];
}

long long vp_pcap_frames(int handle) {
  struct vp_pcap_tap *t = tap_of(handle);
  return t ? t->frames : -1;
}

long long vp_pcap_errors(int handle) {
  struct vp_pcap_tap *t = tap_of(handle);
  return t ? t->errors : -1;
}

// a frame still open when the capture closes was cut by the end of the test and is left out
int vp_pcap_close(int handle) {
  struct vp_pcap_tap *t = tap_of(handle);
  if (!t) return -1;
  fclose(t->file);
  t->file = NULL;
  return (int)t->errors;
}

#ifdef __cplusplus
}
#endif
