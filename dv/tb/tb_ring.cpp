#include "tb_ring.h"

#include "chb_regs.h"

namespace tb {

unsigned record_words(unsigned type)
{
  switch (type) {
    case CHB_REC_DUMP: return CHB_REC_DUMP_WORDS;
    case CHB_REC_EPOCH: return CHB_REC_EPOCH_WORDS;
    case CHB_REC_ACQ: return CHB_REC_ACQ_WORDS;
    case CHB_REC_TMARK: return CHB_REC_TMARK_WORDS;
    case CHB_REC_LOOP: return CHB_REC_LOOP_WORDS;
    default: return 0;
  }
}

RingReader::RingReader(AxilDriver& axil, AxiMem& mem, uint32_t regs, std::string name)
    : axil_(axil), mem_(mem), regs_(regs), name_(std::move(name))
{
}

void RingReader::configure(uint64_t base, unsigned size_log2, uint32_t watermark)
{
  base_ = base;
  size_ = 1u << size_log2;
  axil_.write(regs_ + CHB_RING_BASE_LO, uint32_t(base));
  axil_.write(regs_ + CHB_RING_BASE_HI, uint32_t(base >> 32));
  axil_.write(regs_ + CHB_RING_WATERMARK, watermark);
  axil_.write(regs_ + CHB_RING_CTRL, size_log2 << CHB_RING_CTRL_SIZE_LOG2_SHIFT);
}

void RingReader::enable(bool on)
{
  unsigned log2 = 0;
  while ((1u << log2) < size_) log2++;
  axil_.write(regs_ + CHB_RING_CTRL, (log2 << CHB_RING_CTRL_SIZE_LOG2_SHIFT) | (on ? 1u : 0u));
  if (on) {
    rd_ = 0;
    seq_known_ = true;
    next_seq_ = 0;
    axil_.write(regs_ + CHB_RING_RD, 0);
  }
}

unsigned RingReader::poll()
{
  uint32_t wr = axil_.read(regs_ + CHB_RING_WR);
  if (wr & 7) error(strf("RING_WR 0x%x not a multiple of 8", wr));
  if (wr >= size_) error(strf("RING_WR 0x%x beyond the ring", wr));
  wr &= size_ - 8;
  uint32_t used = (wr - rd_) & (size_ - 1);
  if (used > size_ - 8) error(strf("ring over-full: WR 0x%x RD 0x%x", wr, rd_));

  unsigned count = 0;
  uint32_t consumed = 0;
  while (rd_ != wr) {
    if (read_limit_ && consumed >= read_limit_) break;
    Record record;
    record.offset = rd_;
    uint64_t header = mem_.read64(base_ + rd_);
    record.type = chb_rec_type(header);
    record.words = chb_rec_words(header);
    record.seq = chb_rec_seq(header);
    if ((header >> 20) & 0xFFF) error(strf("record at 0x%x: reserved header bits set (0x%016llx)", rd_,
                                           (unsigned long long)header));
    unsigned type = record.type == CHB_REC_LOST ? chb_rec_info(header) & 0xFF : record.type;
    unsigned expect = record_words(type);
    // An acquisition result has a word per confirmation dwell, at most 15
    bool length_ok = type == CHB_REC_ACQ ? record.words >= 10 && record.words <= 25 : record.words == expect;
    if (!expect || !length_ok) {
      error(strf("record at 0x%x: type 0x%02x length %u (header 0x%016llx)", rd_, record.type,
                 record.words, (unsigned long long)header));
      rd_ = wr;  // cannot resynchronise
      break;
    }
    uint32_t bytes = 8 * record.words;
    if (((wr - rd_) & (size_ - 1)) < bytes) {
      error(strf("record at 0x%x longer than the published space", rd_));
      rd_ = wr;
      break;
    }
    for (unsigned k = 0; k < record.words; k++) record.data.push_back(mem_.read64(base_ + ((rd_ + 8 * k) & (size_ - 1))));

    // Sequence numbers count every record produced, so a gap is a drop
    if (seq_known_ && record.seq != next_seq_) {
      unsigned gap = (record.seq - next_seq_) & 0xFFFF;
      gaps_ += gap;
    }
    seq_known_ = true;
    next_seq_ = (record.seq + 1) & 0xFFFF;

    if (record.type == CHB_REC_LOST) markers_++;
    records_++;
    if (on_record) on_record(record);
    rd_ = (rd_ + bytes) & (size_ - 1);
    consumed += bytes;
    count++;
  }
  if (count) axil_.write(regs_ + CHB_RING_RD, rd_);
  return count;
}

}  // namespace tb
