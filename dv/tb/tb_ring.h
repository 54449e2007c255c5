#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "tb_axil.h"
#include "tb_mem.h"

namespace tb {

struct Record {
  uint32_t offset = 0;  // byte offset in the ring
  unsigned type = 0;
  unsigned words = 0;
  unsigned seq = 0;
  std::vector<uint64_t> data;  // header first
};

// Host-side reader of one memory ring: reads RING_WR, parses every record up
// to it from the memory model, and hands RING_RD back.
class RingReader {
 public:
  RingReader(AxilDriver& axil, AxiMem& mem, uint32_t regs, std::string name);

  void configure(uint64_t base, unsigned size_log2, uint32_t watermark);
  void enable(bool on);
  // After a core reset the hardware offsets restart at zero
  void forget()
  {
    rd_ = 0;
    seq_known_ = false;
  }
  // Parse what the hardware has published; returns the number of records.
  unsigned poll();
  // Consume at most this many bytes per poll (zero: all), to let the ring fill.
  void set_read_limit(uint32_t bytes) { read_limit_ = bytes; }

  std::function<void(const Record&)> on_record;

  const std::string& name() const { return name_; }
  uint64_t base() const { return base_; }
  uint32_t size() const { return size_; }
  uint32_t rd() const { return rd_; }
  uint64_t records() const { return records_; }
  uint64_t markers() const { return markers_; }
  uint64_t gaps() const { return gaps_; }  // records missing from the sequence
  std::vector<std::string>& errors() { return errors_; }

 private:
  void error(const std::string& text) { errors_.push_back(name_ + ": " + text); }

  AxilDriver& axil_;
  AxiMem& mem_;
  uint32_t regs_;
  std::string name_;
  uint64_t base_ = 0;
  uint32_t size_ = 4096;
  uint32_t rd_ = 0;
  uint32_t read_limit_ = 0;
  bool seq_known_ = false;
  unsigned next_seq_ = 0;
  uint64_t records_ = 0, markers_ = 0, gaps_ = 0;
  std::vector<std::string> errors_;
};

unsigned record_words(unsigned type);

}  // namespace tb
