#include <cinttypes>

#include "sbk_llc_regs.h"
#include "test_util.h"

namespace sbk {

namespace {

// the layout that the injection calls assume, checked on full lines written into known ways
void array_map(Harness& h) {
  if (!h.arrays_found()) {
    h.env.fail("arrays: %s", h.array_error().c_str());
    return;
  }
  const int ways = h.build.num_ways;
  for (int bank = 0; bank < h.build.num_banks; bank++) {
    for (int set : {0, 1, 137, 255}) {
      for (int t = 0; t < 3; t++) {
        const uint64_t line = h.line_in(bank, set, 0x100 + uint64_t(t));
        if (!h.exact_line_write(0, 1, 0, line, ~0ull)) return;
        const int way = h.model->find_way(line);
        if (way < 0 || way >= ways) {
          h.env.fail("line %llx not installed in the model", (unsigned long long)line);
          return;
        }
        const std::string data = h.check_data_row(bank, set, way, h.model->way(bank, set, way).data);
        if (!data.empty()) h.env.fail("data layout: %s", data.c_str());
      }
      const std::string tags = h.check_tag_row(bank, set);
      if (!tags.empty()) h.env.fail("tag layout: %s", tags.c_str());
    }
  }

  // the checks see a flipped bit, and a second flip restores the row
  const uint64_t line = h.line_in(0, 137, 0x100);
  const int way = h.model->find_way(line);
  const LineData& data = h.model->way(0, 137, way).data;
  h.flip_data_bit(0, 137, way, 5, 70);
  if (h.check_data_row(0, 137, way, data).empty()) h.env.fail("data layout: a flipped check bit is not seen");
  h.flip_data_bit(0, 137, way, 5, 70);
  h.flip_tag_bit(0, 137, way, 3);
  if (h.check_tag_row(0, 137).empty()) h.env.fail("tag layout: a flipped entry bit is not seen");
  h.flip_tag_bit(0, 137, way, 3);
  if (!h.check_data_row(0, 137, way, data).empty() || !h.check_tag_row(0, 137).empty())
    h.env.fail("layout: the row differs after flipping a bit twice");
}

}  // namespace

SBK_TEST("top_array_map", array_map);

}  // namespace sbk
