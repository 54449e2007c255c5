#pragma once

#include <map>
#include <vector>

#include "chb_model.h"

namespace chb {

// One start of a channel with what was accepted for it
struct Session {
  Command start;
  ChannelConfig cfg;
  std::vector<uint8_t> primary;
  std::vector<uint8_t> secondary;
  uint32_t generation = 0;
  uint64_t stop = kNever;
  bool forced = false;    // ended by overrun or stream break
  bool cancelled = false;
  std::map<uint64_t, Command> updates;
};

// Per-channel state of the correlator recurrences
struct ChannelState {
  uint64_t carr = 0;  // c, 32.32
  uint64_t code = 0;  // p, 14.32
  uint32_t periods = 0;
  uint32_t sec = 0;
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;
  uint32_t int_len = 1;
  uint32_t count = 0;
  std::array<int32_t, 12> acc{};
  bool first = true;
  bool restarted = false;
  uint32_t seq = 0;
  bool epoch = false; // code epoch at the next sample
  uint32_t noise = 0;
  int64_t noise_chip = 0;
};

class ChannelModel {
 public:
  ChannelModel(Model& model, int ch) : model_(model), ch_(ch) {}

  // Judge-side bookkeeping
  Session* live();
  const Session* live() const;
  std::vector<Session> sessions;
  uint32_t generation = 0;
  int64_t t_floor = -1;

  // Processing side
  void reset_run();
  void advance(uint64_t last);
  void retract(uint64_t after);
  bool processing(const Session* s) const;
  bool session_done(size_t index) const;
  uint64_t next_sample() const { return next_; }
  const ChannelState& state() const { return st_; }

 private:
  void init(const Session& s);
  bool taken_over(uint64_t last) const;
  void process(const Session& s, uint64_t n, std::map<uint64_t, Command>::const_iterator& upd,
               std::map<uint64_t, uint64_t>::const_iterator& ep);
  void close(const Session& s, uint64_t n, uint32_t int_len, int32_t carr_rate, uint32_t code_rate);
  uint8_t chip(const Session& s, int64_t i) const;

  Model& model_;
  int ch_;
  size_t proc_ = 0;
  bool started_ = false;
  uint64_t next_ = 0;
  ChannelState st_;
};

}  // namespace chb
