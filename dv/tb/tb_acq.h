#pragma once

#include <string>
#include <vector>

#include "chb_acq.h"
#include "tb_common.h"

namespace tb {

struct AcqOutcome {
  uint32_t refusal = 0;
  chb::AcqResult result;
  std::vector<uint64_t> words;  // the design's record
  uint32_t offset = 0;          // its byte offset in the measurement ring
  uint64_t harness_cycles = 0;  // start write to ACQ_STATUS.busy seen clear
  uint32_t acq_cycles = 0;      // ACQ_CYCLES
  bool hit = false;             // cache hit at the start
  bool recorded = false;
};

// Drives the acquisition registers and checks every search against the model.
class AcqDriver {
 public:
  explicit AcqDriver(Bench& bench);

  Bench& bench;
  Env& env;
  chb::AcqEngine engine;
  chb::AcqTrace* trace = nullptr;  // rows and exponents of the next checked search

  // A GPS C/A search over nd Doppler bins centred on centre_hz, bins of 500 / C Hz
  chb::AcqRequest gps(int prn, uint64_t c0, uint32_t size = 0, uint32_t nd = 8, double centre_hz = 0.0,
                      uint32_t coh = 1) const;
  uint32_t dec_step(uint32_t bins) const;
  int32_t dopp_word(double hz, uint32_t dec_step) const;
  double dopp_hz(int32_t word, uint32_t dec_step) const;
  // Capture start this many words behind the writer
  uint64_t behind(uint64_t words);
  // Wide stream: C0, the handoff sample and W are in the wide index (wide samples and
  // RING2_WR_WORD). An L5 search over nd bins of 500 Hz centred on centre_hz, 4,096 bins
  // per millisecond of wide samples.
  chb::AcqRequest l5(int prn, bool pilot, uint64_t c0, uint32_t nd = 8, double centre_hz = 0.0) const;
  uint64_t behind_wide(uint64_t words);
  uint64_t wr_word(uint32_t stream);  // RING_WR_WORD, or RING2_WR_WORD for stream 2

  void write_request(const chb::AcqRequest& req);
  // Writes the request and ACQ_CTRL.start; the refusal is judged by the model
  uint32_t start(const chb::AcqRequest& req, const std::string& what);
  bool busy() const { return running_; }
  uint64_t start_cycle() const { return start_cycle_; }  // core cycle of the ACQ_CTRL.start write
  uint64_t start_wr_word() const { return wr_start_; }   // RING_WR_WORD read just before that write
  // Waits for ACQ_STATUS.busy to clear, polling every few cycles
  bool wait_done(uint64_t limit_cycles, const std::string& what);
  // Takes the record, compares it word by word, checks the registers and takes in a handoff
  AcqOutcome check_result(const std::string& what, int expect_error = -1);
  AcqOutcome search(const chb::AcqRequest& req, const std::string& what, uint64_t limit_cycles = 4000000);

  // A start while a search runs: refused as busy, the search goes on
  void start_refused_while_busy(const chb::AcqRequest& req, const std::string& what);
  void abort();
  void flush();
  void write_code_ram(uint32_t addr, uint32_t data);
  // A core reset or a break that ends a search without a record (core reset)
  void note_core_reset();
  // The running search will end with an error the test caused
  void expect_overruns(uint32_t min, uint32_t max) { overruns_min_ = min, overruns_max_ = max; }
  // The stream broke with the writer at or before this word, so the next record's bounds on W end there
  void note_writer_end(uint64_t word) { wr_end_ = word, wr_end_known_ = true; }

  // Truth of the generated sky: 4k + p and Doppler bin of a satellite in a request (of
  // bench.wide for a wide search)
  uint32_t truth_offset(const chb::AcqRequest& req, size_t sat, uint32_t length = 1023) const;
  uint32_t truth_dopp(const chb::AcqRequest& req, size_t sat) const;
  void expect_found(const chb::AcqRequest& req, const AcqOutcome& out, size_t sat, const std::string& what,
                    uint32_t length = 1023);

 private:
  chb::AcqRequest req_;
  bool running_ = false;
  uint64_t start_cycle_ = 0;
  uint64_t done_cycle_ = 0;
  uint64_t wr_start_ = 0;
  bool epoch_valid_ = false;
  uint64_t epoch_min_ = 0;
  uint32_t overruns_start_ = 0;
  uint32_t overruns_min_ = 0, overruns_max_ = 0;
  bool hit_ = false;
  uint32_t last_refusal_ = 0;
  uint64_t wr_end_ = 0;
  bool wr_end_known_ = false;
};

}  // namespace tb
