#include <algorithm>

#include "chb_model.h"

namespace chb {

namespace {

// C/A phase-selector stages of PRN 1..32
const uint8_t kCaTaps[32][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9},  {1, 9}, {2, 10}, {1, 8}, {2, 9},  {3, 10}, {2, 3}, {3, 4},
    {5, 6}, {6, 7}, {7, 8}, {8, 9},  {9, 10}, {1, 4}, {2, 5}, {3, 6}, {4, 7},  {5, 8}, {6, 9},
    {1, 3}, {4, 6}, {5, 7}, {6, 8},  {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8},  {4, 9}};

// Initial XB states of PRN 1..4, stage 1 at bit 0. Interface Specification, Navstar GPS Space
// Segment/User Segment L5 Interfaces, table of code phase assignments.
const char* const kL5XbInit[2][4] = {
    {"0101011100100", "1100000110101", "0100000001000", "1011000100110"},   // I5
    {"1001011001100", "0100011110110", "1111000100011", "0011101101010"}};  // Q5

uint32_t parity(uint32_t v) { return static_cast<uint32_t>(__builtin_parity(v)); }

}  // namespace

uint32_t ca_g2_out(int prn) {
  if (prn < 1 || prn > 32) return 0;
  return (1u << (kCaTaps[prn - 1][0] - 1)) | (1u << (kCaTaps[prn - 1][1] - 1));
}

uint32_t l5_xb_init(int prn, bool pilot) {
  if (prn < 1 || prn > 4) return 0;
  uint32_t state = 0;
  const char* stages = kL5XbInit[pilot ? 1 : 0][prn - 1];
  for (int x = 0; x < 13; ++x) state |= uint32_t(stages[x] == '1') << x;
  return state;
}

void ChannelConfig::set_gps_l5(int prn, bool pilot) {
  mode = 0;
  g1_fb = kL5XaFb;
  g1_out = kL5Out;
  g1_init = 0x1FFF;
  g2_fb = kL5XbFb;
  g2_out = kL5Out;
  g2_init = l5_xb_init(prn, pilot);
  short_cycle = kL5ShortCycle;
}

void ChannelConfig::set_gps_ca(int prn) {
  mode = 0;
  g1_fb = 0x204;
  g1_out = 0x200;
  g1_init = 0x3FF;
  g2_fb = 0x3A6;
  g2_out = ca_g2_out(prn);
  g2_init = 0x3FF;
  short_cycle = 0;
}

uint32_t ChannelConfig::write(uint32_t offset, uint32_t value, bool has_loop) {
  switch (offset) {
    case 0x00:
      mode = value & 1;
      sec_en = (value >> 1) & 1;
      boc_en = (value >> 2) & 1;
      owner = has_loop ? (value >> 3) & 1 : 0;
      vec = has_loop ? (value >> 4) & 3 : 0;
      short_cycle = (value >> 16) & 0x3FFF;
      break;
    case 0x04:
      g1_fb = value & 0x3FFF;
      g1_init = (value >> 16) & 0x3FFF;
      break;
    case 0x08:
      g2_fb = value & 0x3FFF;
      g2_init = (value >> 16) & 0x3FFF;
      break;
    case 0x0C:
      g1_out = value & 0x3FFF;
      g2_out = (value >> 16) & 0x3FFF;
      break;
    case 0x10:
      mem_base = value & 0x1FFF;
      break;
    case 0x14:
      sec_base = value & 0x1FFF;
      break;
    case 0x18:
      spacing = std::min(32768u, std::max(1638u, value & 0xFFFF));
      break;
    default:
      break;
  }
  return read(offset);
}

uint32_t ChannelConfig::read(uint32_t offset) const {
  switch (offset) {
    case 0x00:
      return mode | (uint32_t(sec_en) << 1) | (uint32_t(boc_en) << 2) | (owner << 3) | (vec << 4) | (short_cycle << 16);
    case 0x04:
      return g1_fb | (g1_init << 16);
    case 0x08:
      return g2_fb | (g2_init << 16);
    case 0x0C:
      return g1_out | (g2_out << 16);
    case 0x10:
      return mem_base;
    case 0x14:
      return sec_base;
    case 0x18:
      return spacing;
    default:
      return 0;
  }
}

std::vector<uint8_t> gold_code(const ChannelConfig& cfg, uint32_t length) {
  std::vector<uint8_t> chips(length);
  uint32_t s1 = cfg.g1_init & 0x3FFF;
  uint32_t s2 = cfg.g2_init & 0x3FFF;
  for (uint32_t x = 0; x < length; ++x) {
    if (cfg.short_cycle && x && x % cfg.short_cycle == 0) s1 = cfg.g1_init & 0x3FFF;
    chips[x] = static_cast<uint8_t>(parity(s1 & cfg.g1_out) ^ parity(s2 & cfg.g2_out));
    s1 = ((s1 << 1) | parity(s1 & cfg.g1_fb)) & 0x3FFF;
    s2 = ((s2 << 1) | parity(s2 & cfg.g2_fb)) & 0x3FFF;
  }
  return chips;
}

std::vector<uint8_t> memory_code(const std::vector<uint32_t>& ram, uint32_t base, uint32_t length) {
  std::vector<uint8_t> chips(length);
  for (uint32_t x = 0; x < length; ++x) {
    uint32_t word = ram[(base + x / 32) % kCodeRamWords];
    chips[x] = static_cast<uint8_t>((word >> (x % 32)) & 1);
  }
  return chips;
}

}  // namespace chb
