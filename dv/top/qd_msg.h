// Coherent messages and bit packing

#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>

namespace qd {

using Line = std::array<uint8_t, 64>;

// Codes from the shared package
enum : uint8_t { REQ_RD_SHARED = 0, REQ_RD_UNIQUE = 1, REQ_RD_CUR = 2, REQ_WR_LINE = 4, REQ_WR_TAGS = 5, REQ_EVICT = 6 };
enum : uint8_t { SNP_INV = 0, SNP_SHARED = 1, SNP_CUR = 2 };
enum : uint8_t { RSP_CMP = 0, RSP_SNP_I = 1, RSP_SNP_S = 2 };
enum : uint8_t { DAT_RD_S = 0, DAT_RD_U = 1, DAT_RD_I = 2, DAT_SNP_I = 3, DAT_SNP_S = 4 };
enum : uint8_t { ST_OK = 0, ST_ERR = 1, ST_TAG_MISM = 2, ST_UNKNOWN = 3 };
enum : uint8_t { TAGOP_NONE = 0, TAGOP_CHECK = 1, TAGOP_FETCH = 2, TAGOP_STORE = 3 };
enum : uint8_t {
  MK_NONE = 0, MK_C_REQ = 1, MK_C_WREQ = 2, MK_C_SNP = 3, MK_A_RREQ = 4, MK_A_WREQ = 5,
  MK_C_RSP = 8, MK_C_DAT = 9, MK_A_RSP = 10, MK_A_DAT = 11, MK_S_DAT = 12
};
enum : uint8_t { LS_ACTIVE = 3 };

constexpr int HALF_WORDS = 32;
constexpr int REQ_BITS = 656;
constexpr int SNP_BITS = 52;
constexpr int RSP_BITS = 15;
constexpr int DAT_BITS = 543;

// Read and write a field of up to 64 bits in a little-endian word array
inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  int index = lsb >> 5, shift = lsb & 31;
  int count = (shift + width + 31) >> 5;
  unsigned __int128 chunk = 0;
  for (int i = 0; i < count; ++i) chunk |= (unsigned __int128)words[index + i] << (32 * i);
  chunk >>= shift;
  return width >= 64 ? uint64_t(chunk) : uint64_t(chunk) & ((1ull << width) - 1);
}

inline void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  int index = lsb >> 5, shift = lsb & 31;
  int count = (shift + width + 31) >> 5;
  unsigned __int128 field_mask = width >= 64 ? ~uint64_t(0) : ((1ull << width) - 1);
  unsigned __int128 chunk = 0;
  for (int i = 0; i < count; ++i) chunk |= (unsigned __int128)words[index + i] << (32 * i);
  chunk &= ~(field_mask << shift);
  chunk |= ((unsigned __int128)value & field_mask) << shift;
  for (int i = 0; i < count; ++i) words[index + i] = uint32_t(chunk >> (32 * i));
}

inline void get_line(const uint32_t* words, int lsb, Line& line) {
  for (int i = 0; i < 8; ++i) {
    uint64_t word = get_bits(words, lsb + 64 * i, 64);
    memcpy(&line[8 * i], &word, 8);
  }
}

inline void set_line(uint32_t* words, int lsb, const Line& line) {
  for (int i = 0; i < 8; ++i) {
    uint64_t word;
    memcpy(&word, &line[8 * i], 8);
    set_bits(words, lsb + 64 * i, 64, word);
  }
}

struct Req {
  uint8_t op = 0, id = 0, ptag = 0, tagop = 0, gmask = 0;
  uint64_t laddr = 0, mask = 0;
  uint16_t atag = 0;
  Line data{};
};

struct Snp {
  uint8_t op = 0, id = 0;
  uint64_t laddr = 0;
};

struct Rsp {
  uint8_t op = 0, id = 0, status = 0;
};

struct Dat {
  uint8_t op = 0, id = 0, status = 0;
  uint16_t atag = 0;
  Line data{};
};

// Pack and unpack, element lane at lane * width
inline void pack(uint32_t* w, int base, const Req& m) {
  set_line(w, base, m.data);
  set_bits(w, base + 512, 16, m.atag);
  set_bits(w, base + 528, 64, m.mask);
  set_bits(w, base + 592, 4, m.gmask);
  set_bits(w, base + 596, 2, m.tagop);
  set_bits(w, base + 598, 4, m.ptag);
  set_bits(w, base + 602, 42, m.laddr);
  set_bits(w, base + 644, 8, m.id);
  set_bits(w, base + 652, 4, m.op);
}

inline void unpack(const uint32_t* w, int base, Req& m) {
  get_line(w, base, m.data);
  m.atag = uint16_t(get_bits(w, base + 512, 16));
  m.mask = get_bits(w, base + 528, 64);
  m.gmask = uint8_t(get_bits(w, base + 592, 4));
  m.tagop = uint8_t(get_bits(w, base + 596, 2));
  m.ptag = uint8_t(get_bits(w, base + 598, 4));
  m.laddr = get_bits(w, base + 602, 42);
  m.id = uint8_t(get_bits(w, base + 644, 8));
  m.op = uint8_t(get_bits(w, base + 652, 4));
}

inline void pack(uint32_t* w, int base, const Snp& m) {
  set_bits(w, base, 42, m.laddr);
  set_bits(w, base + 42, 6, m.id);
  set_bits(w, base + 48, 4, m.op);
}

inline void unpack(const uint32_t* w, int base, Snp& m) {
  m.laddr = get_bits(w, base, 42);
  m.id = uint8_t(get_bits(w, base + 42, 6));
  m.op = uint8_t(get_bits(w, base + 48, 4));
}

inline void pack(uint32_t* w, int base, const Rsp& m) {
  set_bits(w, base, 3, m.status);
  set_bits(w, base + 3, 8, m.id);
  set_bits(w, base + 11, 4, m.op);
}

inline void unpack(const uint32_t* w, int base, Rsp& m) {
  m.status = uint8_t(get_bits(w, base, 3));
  m.id = uint8_t(get_bits(w, base + 3, 8));
  m.op = uint8_t(get_bits(w, base + 11, 4));
}

inline void pack(uint32_t* w, int base, const Dat& m) {
  set_line(w, base, m.data);
  set_bits(w, base + 512, 16, m.atag);
  set_bits(w, base + 528, 3, m.status);
  set_bits(w, base + 531, 8, m.id);
  set_bits(w, base + 539, 4, m.op);
}

inline void unpack(const uint32_t* w, int base, Dat& m) {
  get_line(w, base, m.data);
  m.atag = uint16_t(get_bits(w, base + 512, 16));
  m.status = uint8_t(get_bits(w, base + 528, 3));
  m.id = uint8_t(get_bits(w, base + 531, 8));
  m.op = uint8_t(get_bits(w, base + 539, 4));
}

template <class T> constexpr int bits_of();
template <> constexpr int bits_of<Req>() { return REQ_BITS; }
template <> constexpr int bits_of<Snp>() { return SNP_BITS; }
template <> constexpr int bits_of<Rsp>() { return RSP_BITS; }
template <> constexpr int bits_of<Dat>() { return DAT_BITS; }

// Field-exact comparison
inline bool operator==(const Req& a, const Req& b) {
  return a.op == b.op && a.id == b.id && a.ptag == b.ptag && a.tagop == b.tagop && a.gmask == b.gmask &&
         a.laddr == b.laddr && a.mask == b.mask && a.atag == b.atag && a.data == b.data;
}
inline bool operator==(const Snp& a, const Snp& b) { return a.op == b.op && a.id == b.id && a.laddr == b.laddr; }
inline bool operator==(const Rsp& a, const Rsp& b) { return a.op == b.op && a.id == b.id && a.status == b.status; }
inline bool operator==(const Dat& a, const Dat& b) {
  return a.op == b.op && a.id == b.id && a.status == b.status && a.atag == b.atag && a.data == b.data;
}

inline uint32_t line_sum(const Line& line) {
  uint32_t sum = 2166136261u;
  for (uint8_t byte : line) sum = (sum ^ byte) * 16777619u;
  return sum;
}

inline std::string str(const Req& m) {
  char text[200];
  snprintf(text, sizeof text, "req{op=%u id=%u laddr=0x%llx ptag=%u tagop=%u gmask=0x%x mask=0x%016llx atag=0x%04x data#%08x}",
           m.op, m.id, (unsigned long long)m.laddr, m.ptag, m.tagop, m.gmask, (unsigned long long)m.mask, m.atag,
           line_sum(m.data));
  return text;
}
inline std::string str(const Snp& m) {
  char text[100];
  snprintf(text, sizeof text, "snp{op=%u id=%u laddr=0x%llx}", m.op, m.id, (unsigned long long)m.laddr);
  return text;
}
inline std::string str(const Rsp& m) {
  char text[100];
  snprintf(text, sizeof text, "rsp{op=%u id=%u st=%u}", m.op, m.id, m.status);
  return text;
}
inline std::string str(const Dat& m) {
  char text[120];
  snprintf(text, sizeof text, "dat{op=%u id=%u st=%u atag=0x%04x data#%08x}", m.op, m.id, m.status, m.atag,
           line_sum(m.data));
  return text;
}

// Initial memory content, a hash of the line address
inline uint64_t mix64(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  x ^= x >> 33;
  return x;
}

inline Line initial_line(uint64_t laddr) {
  Line line{};
  for (int i = 0; i < 8; ++i) {
    uint64_t word = mix64(laddr * 8 + i + 0x51ull);
    for (int b = 0; b < 8; ++b) line[8 * i + b] = uint8_t(word >> (8 * b));
  }
  return line;
}

inline uint16_t initial_tags(uint64_t laddr) { return uint16_t(mix64(laddr ^ 0x7a6ull) >> 17); }

}  // namespace qd
