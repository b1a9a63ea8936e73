// Plan segment fields as seg_t carries them from the planner to the repacker
#pragma once

#include <cstdint>

namespace sj_plan {

struct PlanSeg {
  unsigned ctx = 0;
  bool chunk_first = false;
  bool chunk_last = false;
  unsigned open_bytes = 0;
  unsigned seg_bytes = 0;
  bool flush = false;
  bool hold = false;
  bool tail = false;
  bool out_last = false;
  bool last_piece = false;
  bool unit_begin = false;
  bool tq_pop = false;
  uint64_t unit = 0;
  bool fail = false;
  bool idle = false;

  bool operator==(const PlanSeg& other) const {
    return ctx == other.ctx && chunk_first == other.chunk_first &&
           chunk_last == other.chunk_last && open_bytes == other.open_bytes &&
           seg_bytes == other.seg_bytes && flush == other.flush && hold == other.hold &&
           tail == other.tail && out_last == other.out_last && last_piece == other.last_piece &&
           unit_begin == other.unit_begin && tq_pop == other.tq_pop && unit == other.unit &&
           fail == other.fail && idle == other.idle;
  }
};

}  // namespace sj_plan
