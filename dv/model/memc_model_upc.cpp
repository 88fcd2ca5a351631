#include "memc_model.h"

#include <stdexcept>

namespace memc {

namespace {

// LIMITS
constexpr int VecXMax = 512;
constexpr int VecYMax = 256;
constexpr unsigned WeightMax = 64;

int clamp_x(int x) { return std::clamp(x, -VecXMax, VecXMax); }
int clamp_y(int y) { return std::clamp(y, -VecYMax, VecYMax); }

}  // namespace

// BLOCK CONTROLS
unsigned median_weight(unsigned consist, unsigned threshold, unsigned slope) {
  const unsigned above = consist > threshold ? consist - threshold : 0;
  return std::min(WeightMax, above * slope);
}

BlockControl block_control(const ErodedRecord& record, unsigned alpha, unsigned threshold,
                           unsigned slope, unsigned ramp) {
  BlockControl block;
  if (alpha == 0) return block;

  // bwd is negated before the clamp
  const int forward_x = clamp_x(record.fwd_x), forward_y = clamp_y(record.fwd_y);
  const int backward_x = clamp_x(-record.bwd_x), backward_y = clamp_y(-record.bwd_y);
  const bool take_forward = record.covered || (!record.uncovered && alpha < 32);
  block.dx = take_forward ? forward_x : backward_x;
  block.dy = take_forward ? forward_y : backward_y;

  if (record.covered)
    block.mode = BlockMode::Covered;
  else if (record.uncovered)
    block.mode = BlockMode::Uncovered;
  else
    block.median = median_weight(record.consist, threshold, slope);
  block.ramp = std::min(WeightMax, ramp);
  return block;
}

BlockField estimated_blocks(const ErodedField& field, unsigned alpha, unsigned threshold,
                            unsigned slope, unsigned ramp) {
  BlockField out;
  out.columns = field.columns;
  out.rows = field.rows;
  out.blocks.reserve(field.records.size());
  for (const ErodedRecord& record : field.records)
    out.blocks.push_back(block_control(record, alpha, threshold, slope, ramp));
  return out;
}

BlockField constant_blocks(unsigned width, unsigned height, unsigned alpha, int dx, int dy,
                           unsigned ramp) {
  BlockControl block;
  if (alpha != 0) {
    block.dx = clamp_x(dx);
    block.dy = clamp_y(dy);
    block.ramp = std::min(WeightMax, ramp);
  }
  BlockField out;
  out.columns = width / 4;
  out.rows = height / 4;
  out.blocks.assign(static_cast<size_t>(out.columns) * out.rows, block);
  return out;
}

// RENDERING
template <typename T>
void render_blocks(const Frame& prev, const Frame& next, unsigned alpha, const BlockField& field,
                   unsigned guard_left, unsigned guard_right, bool interlaced, bool bottom,
                   std::vector<T>& out_y, std::vector<T>& out_c, bool exact_positions) {
  using K = Kernels<T>;
  if (K::exact && exact_positions) throw std::logic_error("render_blocks: exact positions need double");
  const unsigned width = prev.width, height = prev.height;
  if (next.width != width || next.height != height)
    throw std::logic_error("render_blocks: pictures of different sizes");
  if (width % 4 != 0 || height % 4 != 0 || field.columns != width / 4 || field.rows != height / 4 ||
      field.blocks.size() != static_cast<size_t>(field.columns) * field.rows)
    throw std::logic_error("render_blocks: block field does not fit the picture");
  if (guard_left + guard_right >= width) throw std::logic_error("render_blocks: guards too wide");
  if (alpha > 63) throw std::logic_error("render_blocks: alpha above 63");

  const unsigned first = guard_left, last = width - guard_right;
  const size_t columns = last - first;
  out_y.resize(columns * (interlaced ? height / 2 : height));
  out_c.resize(out_y.size());

  // At alpha 0 every block is normal with zero offsets and no weights
  const BlockControl still;
  const size_t pitch = width;
  const unsigned half = width / 2;
  std::vector<Offsets<T>> row_offsets(field.columns);
  size_t out = 0;
  for (unsigned line = 0; line < height; ++line) {
    if (interlaced && (line & 1) != static_cast<unsigned>(bottom)) continue;
    const unsigned r = line / 4;
    for (unsigned c = 0; c < field.columns; ++c) {
      const BlockControl& block = alpha ? field.blocks[static_cast<size_t>(r) * field.columns + c] : still;
      row_offsets[c] = exact_positions ? K::exact_offsets(alpha, block.dx, block.dy)
                                       : K::offsets(alpha, block.dx, block.dy);
    }

    const T row = static_cast<T>(16 * static_cast<long>(line));
    const size_t at_line = static_cast<size_t>(line) * pitch;
    for (unsigned x = first; x < last; ++x, ++out) {
      const BlockControl& block =
          alpha ? field.blocks[static_cast<size_t>(r) * field.columns + x / 4] : still;
      const Offsets<T>& off = row_offsets[x / 4];
      const T column = static_cast<T>(16 * static_cast<long>(x));
      const T pair = static_cast<T>(16 * static_cast<long>(x / 2));
      const T chroma_prev = exact_positions ? K::exact_chroma_offset(off.op_x) : K::chroma_offset(off.op_x);
      const T chroma_next = exact_positions ? K::exact_chroma_offset(off.on_x) : K::chroma_offset(off.on_x);
      const unsigned parity = x & 1;

      // compensated samples, chroma of the pixel's own kind
      const T luma_a = K::bilinear(prev.y.data(), pitch, 1, width, height, column + off.op_x, row + off.op_y);
      const T luma_b = K::bilinear(next.y.data(), pitch, 1, width, height, column + off.on_x, row + off.on_y);
      const T chroma_a = K::bilinear(prev.c.data() + parity, pitch, 2, half, height,
                                     pair + chroma_prev, row + off.op_y);
      const T chroma_b = K::bilinear(next.c.data() + parity, pitch, 2, half, height,
                                     pair + chroma_next, row + off.on_y);

      // co-located stored samples
      const T luma_n0 = prev.y[at_line + x], luma_n1 = next.y[at_line + x];
      const T chroma_n0 = prev.c[at_line + x], chroma_n1 = next.c[at_line + x];

      out_y[out] = K::compose(luma_a, luma_b, luma_n0, luma_n1, alpha, block);
      out_c[out] = K::compose(chroma_a, chroma_b, chroma_n0, chroma_n1, alpha, block);
    }
  }
}

template void render_blocks<int>(const Frame&, const Frame&, unsigned, const BlockField&, unsigned,
                                 unsigned, bool, bool, std::vector<int>&, std::vector<int>&, bool);
template void render_blocks<double>(const Frame&, const Frame&, unsigned, const BlockField&,
                                    unsigned, unsigned, bool, bool, std::vector<double>&,
                                    std::vector<double>&, bool);

}  // namespace memc
