#include "common.h"

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <set>
#include <sstream>

using namespace tb;

namespace {

// SETTINGS
// Eight E buffers, so a sequence of up to eight pictures reuses none and picture n of the
// sequence lies in E buffer n.
memc::Settings post_settings(unsigned width, unsigned height, unsigned rate_in,
                             unsigned rate_out, bool vec_const) {
  memc::Settings s = me_settings(width, height, rate_in, rate_out);
  s.rings[memc::RingEro].count = 8;
  s.vec_const = vec_const;
  return s;
}

uint64_t ero_size(const memc::Settings& s) { return uint64_t(s.width) * s.height / 2; }

uint64_t ero_buffer(const memc::Settings& s, unsigned slot) {
  const memc::Ring& ring = s.rings[memc::RingEro];
  return ring.base + uint64_t(slot) * ring.stride;
}

// VPOST_CTRL and GMF_CTRL are working registers taken by the next commit, and the model
// takes its controls for the pictures captured after the call, so both are set before the
// commit that starts a sequence.
void set_controls(Instance& dut, const memc::PostControls& controls) {
  dut.write(reg::kVpostCtrl, (controls.occlusion & 0xFF) | (controls.divergence & 0xFF) << 8);
  dut.write(reg::kGmfCtrl, (controls.bound & 0x3FF) | (controls.min_samples & 0x7F) << 16);
  dut.model->set_post_controls(controls);
}

int sign_extend(uint32_t value, unsigned bits) {
  return int32_t(value << (32 - bits)) >> (32 - bits);
}

// E WRITES
// Write ID 2 belongs to the post-processing pass. Every acknowledged burst is kept by its end
// address, and a burst outside the E buffers of the sequence is an error.
struct EroWrites {
  memc::Settings settings;
  std::set<uint64_t> ends;
  std::vector<std::string> stray;

  void attach(Instance& dut, const memc::Settings& s) {
    settings = s;
    ends.clear();
    stray.clear();
    dut.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t) {
      if (id != 2) return;
      const uint64_t end = address + 64ull * beats;
      const memc::Ring& ring = settings.rings[memc::RingEro];
      bool inside = false;
      for (unsigned slot = 0; slot < ring.count; ++slot) {
        uint64_t base = ero_buffer(settings, slot);
        inside |= address >= base && end <= base + ero_size(settings);
      }
      if (!inside) {
        char text[96];
        snprintf(text, sizeof text, "write ID 2 at 0x%" PRIx64 ", %u beats", address, beats);
        stray.push_back(text);
      }
      ends.insert(end);
    };
  }

  bool complete(unsigned slot) const {
    return ends.count(ero_buffer(settings, slot) + ero_size(settings)) > 0;
  }
};

void fill_ero_ring(Instance& dut, const memc::Settings& s) {
  const memc::Ring& r = s.rings[memc::RingEro];
  for (uint64_t at = r.base; at < r.base + uint64_t(r.count) * r.stride; ++at)
    dut.dram.write_byte(at, fill_byte(at));
}

// The specification gives no busy flag for post-processing, so the end of a pass is the
// acknowledgement of the last burst of its E buffer.
void wait_ero(Bench& bench, const EroWrites& writes, unsigned slot, unsigned pic,
              unsigned limit = 60000) {
  const uint64_t give_up = bench.cycle() + limit;
  bench.run_until([&] { return writes.complete(slot) || bench.cycle() > give_up; },
                  "E buffer written");
  check(writes.complete(slot), "E buffer %u of picture %u not complete %u cycles after it was "
        "due", slot, pic, limit);
}

// One E buffer against the model, naming the first record that differs
void check_ero(Instance& dut, const memc::Settings& s, unsigned slot, unsigned pic) {
  std::vector<uint8_t> expected = dut.model->eroded_bytes(pic);
  check(expected.size() == ero_size(s), "model E bytes of picture %u: %zu, buffer %" PRIu64,
        pic, expected.size(), ero_size(s));
  std::vector<uint8_t> seen = dut.dram.read_bytes(ero_buffer(s, slot), expected.size());
  if (seen == expected) return;
  size_t byte = 0;
  while (seen[byte] == expected[byte]) ++byte;
  const size_t record = byte / 8;
  auto word = [&](const std::vector<uint8_t>& bytes) {
    uint64_t value = 0;
    for (unsigned i = 0; i < 8; ++i) value |= uint64_t(bytes[record * 8 + i]) << (8 * i);
    return value;
  };
  unsigned differ = 0;
  for (size_t at = 0; at < expected.size(); at += 8)
    differ += !std::equal(seen.begin() + long(at), seen.begin() + long(at) + 8,
                          expected.begin() + long(at));
  const unsigned columns = s.width / 4;
  fail("picture %u E buffer %u: record (%zu, %zu) is 0x%016" PRIx64 ", model 0x%016" PRIx64
       "; %u of %zu records differ", pic, slot, record % columns, record / columns, word(seen),
       word(expected), differ, expected.size() / 8);
}

// Passes of every captured picture ended, with their results loaded (interface specification,
// Busy bits and pass results)
constexpr uint32_t kStatusVpostBusy = 1u << 7;
uint64_t vec_delay = 0;  // longest wait for the busy bits, cycles

void wait_post_results(Bench& bench, Instance& dut, unsigned pic) {
  const uint64_t from = bench.cycle();
  uint32_t status;
  while ((status = dut.read(reg::kStatus)) & (reg::kStatusMeBusy | kStatusVpostBusy)) {
    check(bench.cycle() < from + 20000, "picture %u: STATUS 0x%x 20000 cycles after the last E "
          "burst was acknowledged", pic, status);
    bench.run(8);
  }
  vec_delay = std::max(vec_delay, bench.cycle() - from);
}

// VEC_* after the pass of pic
void check_vec_regs(Bench& bench, Instance& dut, unsigned pic) {
  const memc::VecStats* stats = dut.model->vec_stats(pic);
  check(stats != nullptr, "model has no vector statistics of picture %u", pic);
  wait_post_results(bench, dut, pic);
  for (auto [address, value] : vec_reg_values(*stats)) {
    const uint32_t seen = dut.read(address) & vec_reg_bits(address);
    check(seen == value, "picture %u: register 0x%03x reads 0x%08x, model 0x%08x", pic, address,
          seen, value);
  }
  check(dut.read(reg::kVpostCycles) != 0, "picture %u: VPOST_CYCLES reads 0 after a pass", pic);
}

struct GmfRegs {
  int p1, p2, p3, p4;
  unsigned pic, accepted;
  bool degenerate, refit_degenerate;
};

GmfRegs read_gmf(Instance& dut) {
  GmfRegs regs;
  regs.p1 = sign_extend(dut.read(reg::kGmfP1) & 0xFFFF, 16);
  regs.p2 = sign_extend(dut.read(reg::kGmfP2) & 0xFFFF, 16);
  regs.p3 = sign_extend(dut.read(reg::kGmfP3) & 0x3FFFF, 18);
  regs.p4 = sign_extend(dut.read(reg::kGmfP4) & 0x3FFFF, 18);
  uint32_t status = dut.read(reg::kGmfStatus);
  regs.pic = status & 0xFFFF;
  regs.accepted = status >> 16 & 0x7F;
  regs.degenerate = status >> 24 & 1;
  regs.refit_degenerate = status >> 25 & 1;
  return regs;
}

// GMF_* once the fit of pic has ended, with no later picture captured
void check_gmf_regs(Bench& bench, Instance& dut, unsigned pic) {
  const memc::GmfFit* fit = dut.model->fit(pic);
  check(fit != nullptr, "model ran no fit for picture %u", pic);
  wait_post_results(bench, dut, pic);
  GmfRegs seen = read_gmf(dut);
  check(seen.pic == (pic & 0xFFFF), "picture %u: GMF_STATUS.PIC reads %u with the busy bits "
        "clear", pic, seen.pic);
  check(seen.p1 == fit->params.p1 && seen.p2 == fit->params.p2 && seen.p3 == fit->params.p3 &&
            seen.p4 == fit->params.p4,
        "picture %u: GMF_P1..P4 %d %d %d %d, model %d %d %d %d", pic, seen.p1, seen.p2, seen.p3,
        seen.p4, fit->params.p1, fit->params.p2, fit->params.p3, fit->params.p4);
  check(seen.accepted == fit->accepted && seen.degenerate == fit->degenerate &&
            seen.refit_degenerate == fit->refit_degenerate,
        "picture %u: GMF_STATUS accepted %u degenerate %d refit %d, model %u %d %d", pic,
        seen.accepted, seen.degenerate, seen.refit_degenerate, fit->accepted, fit->degenerate,
        fit->refit_degenerate);
}

// Records flagged in the model's E field of pic
void count_flags(Instance& dut, unsigned pic, unsigned& covered, unsigned& uncovered) {
  const memc::ErodedField* field = dut.model->eroded(pic);
  check(field != nullptr, "model holds no E field of picture %u", pic);
  for (const memc::ErodedRecord& record : field->records) {
    covered += record.covered;
    uncovered += record.uncovered;
  }
}

// SCENES
// Runs dv/scripts/textures.py into its own folder and checks that scene.json describes it.
std::vector<Image> scene_pictures(Bench& bench, const std::string& scene, unsigned width,
                                  unsigned height, int vx, int vy, double zoom,
                                  unsigned pictures, unsigned seed, double cutoff, bool midpoints,
                                  std::string* folder_out = nullptr) {
  char name[128];
  snprintf(name, sizeof name, "%s_%ux%u_%d_%d_%u", scene.c_str(), width, height, vx, vy, seed);
  std::string folder = bench.option("workdir", "build/dv/work/" + test_name()) + "/" + name;
  std::ostringstream command;
  command << "python3 dv/scripts/textures.py " << folder << " --scene " << scene << " --width "
          << width << " --height " << height << " --pictures " << pictures << " --vx " << vx
          << " --vy " << vy << " --seed " << seed << " --cutoff " << cutoff;
  if (scene == "panzoom") command << " --zoom " << zoom;
  if (midpoints) command << " --midpoints";
  command << " > " << folder << ".log 2>&1";
  std::system(("mkdir -p " + folder).c_str());
  int status = std::system(command.str().c_str());
  check(status == 0, "texture generator failed (status %d): %s", status, command.str().c_str());

  std::ifstream json(folder + "/scene.json");
  std::stringstream text;
  text << json.rdbuf();
  auto field = [&](const char* key) {
    std::string all = text.str(), tag = std::string("\"") + key + "\": ";
    size_t at = all.find(tag);
    check(at != std::string::npos, "%s/scene.json has no %s", folder.c_str(), key);
    return std::atof(all.c_str() + at + tag.size());
  };
  check(field("width") == width && field("height") == height && field("vx_quarter_pels") == vx &&
            field("vy_quarter_pels") == vy &&
            std::fabs(field("zoom_per_picture") - (scene == "panzoom" ? zoom : 1.0)) < 1e-9,
        "%s/scene.json does not describe the scene asked for", folder.c_str());

  std::vector<Image> images;
  for (unsigned n = 0; n < pictures; ++n) {
    snprintf(name, sizeof name, "/picture_%04u.yuv", n);
    images.push_back(load_yuv(folder + name, width, height));
  }
  if (folder_out) *folder_out = folder;
  return images;
}

// Rectangles of other textures moving over a background, so the field has covered areas at
// the leading edge of each object and uncovered areas at its trailing edge
struct MovingObject {
  int x, y;            // top left at picture 0
  unsigned w, h;
  int step_x, step_y;  // pixels and lines per picture
  uint64_t seed;
};

Image object_picture(unsigned width, unsigned height, unsigned n, int background_step,
                     const std::vector<MovingObject>& objects) {
  Image image = texture_image(width, height, background_step * int(n), 0, 81);
  for (const MovingObject& object : objects) {
    const int left = object.x + object.step_x * int(n), top = object.y + object.step_y * int(n);
    Image texture = texture_image(width, height, left, top, object.seed);
    for (int row = std::max(0, top); row < std::min<int>(height, top + int(object.h)); ++row)
      for (int x = std::max(0, left); x < std::min<int>(width, left + int(object.w)); ++x) {
        image.luma(x, row) = texture.luma(x, row);
        image.chroma(x, row) = texture.chroma(x, row);
      }
  }
  return image;
}

const std::vector<MovingObject> kObjects = {{40, 16, 48, 32, 6, 2, 91}, {120, 56, 40, 24, -5, 0, 92}};

// PSNR AND RAW FILES
void write_luma(const std::string& path, const std::vector<uint16_t>& luma) {
  FILE* file = fopen(path.c_str(), "wb");
  check(file != nullptr, "cannot write %s", path.c_str());
  for (uint16_t sample : luma) {
    uint8_t bytes[2] = {uint8_t(sample), uint8_t(sample >> 8)};
    fwrite(bytes, 1, 2, file);
  }
  fclose(file);
}

double psnr(const std::vector<uint16_t>& a, const std::vector<uint16_t>& b) {
  double sum = 0;
  for (size_t i = 0; i < a.size(); ++i) sum += double(int(a[i]) - int(b[i])) * (int(a[i]) - int(b[i]));
  double mse = sum / double(a.size());
  return mse == 0 ? INFINITY : 10.0 * std::log10(1023.0 * 1023.0 / mse);
}

bool have_ffmpeg() { return std::system("command -v ffmpeg > /dev/null 2>&1") == 0; }

// Luma PSNR of two gray10le files from ffmpeg's psnr filter
double ffmpeg_psnr(const std::string& seen, const std::string& reference, unsigned width,
                   unsigned height) {
  std::string log = seen + ".psnr.log";
  char size[32];
  snprintf(size, sizeof size, "%ux%u", width, height);
  std::string command = "ffmpeg -hide_banner -nostats -f rawvideo -pix_fmt gray10le -video_size " +
                        std::string(size) + " -i " + seen +
                        " -f rawvideo -pix_fmt gray10le -video_size " + size + " -i " +
                        reference + " -lavfi psnr -f null - > " + log + " 2>&1";
  int status = std::system(command.c_str());
  check(status == 0, "ffmpeg failed (status %d), see %s", status, log.c_str());
  std::ifstream in(log);
  std::string line;
  while (std::getline(in, line)) {
    size_t at = line.find("PSNR");
    if (at == std::string::npos) continue;
    at = line.find("average:", at);
    if (at == std::string::npos) continue;
    std::string value = line.substr(at + 8);
    if (value.rfind("inf", 0) == 0) return INFINITY;
    char* end = nullptr;
    double result = std::strtod(value.c_str(), &end);
    check(end != value.c_str(), "unparsed ffmpeg line: %s", line.c_str());
    return result;
  }
  fail("no PSNR line from ffmpeg in %s", log.c_str());
}

// ONE TRUE VECTOR PER BLOCK
// Interior blocks of a field within a quarter pel of the true vector at their centre
struct Accuracy {
  unsigned interior = 0, close = 0;
  double percent() const { return interior ? 100.0 * close / interior : 0.0; }
};

template <typename TrueVector>
Accuracy accuracy(const memc::VecField& field, unsigned width, unsigned height,
                  TrueVector truth) {
  const double columns = width / 2, rows = height / 2, margin = 8;
  Accuracy result;
  for (unsigned by = 0; by < field.bh; ++by) {
    for (unsigned bx = 0; bx < field.bw; ++bx) {
      double tx, ty;
      truth(bx, by, tx, ty);
      double left = 8.0 * bx + tx / 8.0, top = 8.0 * by + ty / 8.0;
      if (left < margin || top < margin || left + 8 + margin > columns ||
          top + 8 + margin > rows || 8.0 * by + 8 > rows)
        continue;
      ++result.interior;
      const memc::BlockVec& vec = field.v[by * field.bw + bx];
      if (std::fabs(vec.x - tx) <= 1.0 && std::fabs(vec.y - ty) <= 1.0) ++result.close;
    }
  }
  return result;
}

}  // namespace

// POST-PROCESSING AND FITTER
// After every picture, its E buffer against the model's records, VEC_* against the model's
// statistics and GMF_* against the model's fit. Pictures are sent one at a time, so each
// pass is seen on its own.
MEMC_TEST(post_fields, 3010) {
  struct Case {
    const char* name;
    bool objects;
    memc::PostControls controls;
  };
  const Case cases[] = {
      {"pan (10, -6)", false, {}},
      {"objects", true, {6, 3, 24, 12}},
  };
  const unsigned width = 192, height = 96, pictures = 6;
  Instance& dut = bench.dut();
  dut.retain = 16;
  EroWrites writes;

  for (const Case& run : cases) {
    std::vector<Image> images;
    if (run.objects) {
      for (unsigned n = 0; n < pictures; ++n)
        images.push_back(object_picture(width, height, n, 1, kObjects));
    } else {
      images = scene_pictures(bench, "translate", width, height, 10, -6, 1.0, pictures, 21,
                              kNarrowBand, false);
    }
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = post_settings(width, height, 60, 120, true);
    fill_ero_ring(dut, s);
    writes.attach(dut, s);
    set_controls(dut, run.controls);
    dut.commit(s);

    unsigned covered = 0, uncovered = 0;
    for (unsigned n = 0; n < pictures; ++n) {
      dut.send(images[n]);
      bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
      wait_ero(bench, writes, n, n);
      bench.run(16);
      check_ero(dut, s, n, n);
      check_vec_regs(bench, dut, n);
      if (n == 0) {
        GmfRegs regs = read_gmf(dut);
        check(regs.p1 == 0 && regs.p2 == 0 && regs.p3 == 0 && regs.p4 == 0 && regs.pic == 0 &&
                  regs.accepted == 0 && !regs.degenerate && !regs.refit_degenerate,
              "GMF registers not at their reset values after a picture without a predecessor");
      } else {
        check_gmf_regs(bench, dut, n);
      }
      count_flags(dut, n, covered, uncovered);
    }
    unsigned checked = drain_and_check(dut);
    check(checked == pictures - 1, "%u V buffers compared, %u pictures estimated", checked,
          pictures - 1);

    // Every E buffer again at the end, and the space past each field unwritten
    const memc::Ring& ring = s.rings[memc::RingEro];
    for (unsigned slot = 0; slot < ring.count; ++slot) {
      uint64_t base = ero_buffer(s, slot);
      if (slot < pictures) check_ero(dut, s, slot, slot);
      for (uint64_t at = base + (slot < pictures ? ero_size(s) : 0); at < base + ring.stride; ++at)
        check(dut.dram.read_byte(at) == fill_byte(at), "E buffer %u: byte 0x%" PRIx64
              " written%s", slot, at, slot < pictures ? " past the field" : ", never due");
    }
    check(writes.stray.empty(), "%zu writes of ID 2 outside the E buffers, first %s",
          writes.stray.size(), writes.stray.empty() ? "" : writes.stray.front().c_str());
    if (run.objects)
      check(covered > 0 && uncovered > 0, "objects: the model flags %u covered and %u uncovered "
            "records, so the occlusion rules are not exercised", covered, uncovered);
    const memc::GmfFit* last = dut.model->fit(pictures - 1);
    note("%s: %u E buffers and the registers of %u passes equal to the model, %u covered and %u "
         "uncovered records, last fit %d %d %d %d with %u samples kept, the busy bits clear up to %"
         PRIu64 " cycles after the last E burst was acknowledged",
         run.name, pictures, pictures, covered, uncovered, last->params.p1, last->params.p2,
         last->params.p3, last->params.p4, last->accepted, vec_delay + 16);
  }
  dut.on_write_ack = nullptr;
}

// PAN WITH ZOOM
// The vector target on the design's own F(6) and B(6), with the true motion of each block
// from the zoom and pan of the scene at the block centre. The fit of each picture feeds the
// next estimation, so F, B, E and the fit must also equal the model's. The photograph is
// measured the same way and its share printed, but the target is not applied to it, because
// its flat areas carry no motion that a block could match to a quarter pel.
namespace {

void run_pan_zoom(Bench& bench, const char* test, unsigned width, unsigned height, bool photo,
                  unsigned seed, std::vector<std::string>& failures) {
  const unsigned pictures = 7, measured = 6;
  const int vx = 12, vy = -6;
  const double zoom = 1.01, target = 95.0;
  Instance& dut = bench.dut();
  dut.retain = 16;
  char label[96];
  if (photo)
    snprintf(label, sizeof label, "%ux%u photograph", width, height);
  else
    snprintf(label, sizeof label, "%ux%u band %.2f", width, height, kTextureBand);
  std::vector<Image> images;
  if (photo) {
    char name[64];
    snprintf(name, sizeof name, "photo_%ux%u", width, height);
    images = load_pictures(render_photo(bench, name, width, height, vx, vy, zoom, pictures),
                           width, height, pictures);
  } else {
    images = scene_pictures(bench, "panzoom", width, height, vx, vy, zoom, pictures, seed,
                            kTextureBand, false);
  }
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = post_settings(width, height, 60, 60, true);
  EroWrites writes;
  writes.attach(dut, s);
  dut.commit(s);
  for (const Image& image : images) dut.send(image);

  // The figures are printed even when the fields differ from the model
  std::string mismatch;
  try {
    unsigned checked = drain_and_check(dut);
    check(checked == pictures - 1, "%u V buffers compared, %u pictures estimated", checked,
          pictures - 1);
    wait_ero(bench, writes, pictures - 1, pictures - 1);
    bench.run(16);
    for (unsigned pic = 0; pic < pictures; ++pic) check_ero(dut, s, pic, pic);
    check_vec_regs(bench, dut, pictures - 1);
    check_gmf_regs(bench, dut, pictures - 1);
  } catch (const Failure& failure) {
    mismatch = failure.what();
  }
  dut.on_write_ack = nullptr;

  // F(6) lies on the grid of picture 5 and B(6) on that of picture 6. Content at x in
  // picture t is at (x - cx) * zoom + cx + zoom^(t+1) * v / 4 in picture t + 1.
  auto centre = [&](unsigned bx, unsigned by, double& x, double& y) {
    x = 16.0 * bx + 8 - width / 2.0;
    y = 16.0 * by + 8 - height / 2.0;
  };
  auto forward_truth = [&](unsigned bx, unsigned by, double& tx, double& ty) {
    double x, y;
    centre(bx, by, x, y);
    tx = 4 * x * (zoom - 1) + std::pow(zoom, measured) * vx;
    ty = 4 * y * (zoom - 1) + std::pow(zoom, measured) * vy;
  };
  auto backward_truth = [&](unsigned bx, unsigned by, double& tx, double& ty) {
    double x, y;
    centre(bx, by, x, y);
    tx = 4 * x * (1 / zoom - 1) - std::pow(zoom, measured - 1) * vx;
    ty = 4 * y * (1 / zoom - 1) - std::pow(zoom, measured - 1) * vy;
  };
  int slot = dut.model->vec_buffer_index(measured);
  check(slot >= 0, "%s: picture %u was not estimated", label, measured);
  uint64_t buffer = s.rings[memc::RingVec].base + uint64_t(slot) * s.rings[memc::RingVec].stride;
  memc::VecField forward = read_field(dut.dram, buffer, width, height, false);
  memc::VecField backward = read_field(dut.dram, buffer, width, height, true);
  Accuracy f = accuracy(forward, width, height, forward_truth);
  Accuracy b = accuracy(backward, width, height, backward_truth);
  const memc::VecField* model_f = dut.model->forward(measured);
  const memc::VecField* model_b = dut.model->backward(measured);
  check(model_f && model_b, "%s: model holds no fields of picture %u", label, measured);
  Accuracy mf = accuracy(*model_f, width, height, forward_truth);
  Accuracy mb = accuracy(*model_b, width, height, backward_truth);
  const memc::GmfFit* fit = dut.model->fit(measured - 1);
  printf("METRIC: %s %s zoom %.2f pan (%d, %d) quarter pels: F %.1f%% of %u and B %.1f%% of %u "
         "interior blocks within a quarter pel at picture %u (%s), model F %.1f%% B %.1f%%; "
         "model fit of picture %u p3 %d p4 %d (zoom gives %.0f)\n",
         test, label, zoom, vx, vy, f.percent(), f.interior, b.percent(), b.interior, measured,
         photo ? "measured, no target" : "target >= 95%", mf.percent(), mb.percent(),
         measured - 1, fit ? fit->params.p3 : 0, fit ? fit->params.p4 : 0,
         4 * (zoom - 1) * 65536);
  fflush(stdout);
  check(f.interior >= 32 && b.interior >= 32, "%s: only %u and %u interior blocks", label,
        f.interior, b.interior);
  check(mismatch.empty(), "%s: %s", label, mismatch.c_str());
  if (!photo && (f.percent() < target || b.percent() < target)) {
    char text[192];
    snprintf(text, sizeof text, "%s: F %.1f%% and B %.1f%% of interior blocks within a quarter "
             "pel, target %.0f%%", label, f.percent(), b.percent(), target);
    failures.push_back(text);
  }
}

void report(const std::vector<std::string>& failures) {
  std::string text;
  for (const std::string& failure : failures) text += "\n  " + failure;
  check(failures.empty(), "%zu targets missed:%s", failures.size(), text.c_str());
}

}  // namespace

MEMC_TEST(pan_zoom, 3020) {
  std::vector<std::string> failures;
  for (bool photo : {false, true}) {
    try {
      run_pan_zoom(bench, "pan_zoom", 256, 128, photo, 31, failures);
    } catch (const Failure& failure) {
      failures.push_back(failure.what());
    }
  }
  report(failures);
}

// The texture on fewer block rows, for CI
MEMC_TEST(pan_zoom_short, 3021) {
  std::vector<std::string> failures;
  run_pan_zoom(bench, "pan_zoom_short", 256, 96, false, 32, failures);
  report(failures);
}

// UP-CONVERSION ON ESTIMATED VECTORS
// VEC_CONST clear: every output beat against the model, which renders each block from the
// records of E. The harness compares the beats and its watchdog catches a hang.
MEMC_TEST(upc_vectors, 3030) {
  struct Case {
    const char* name;
    unsigned width, height, rate_in, rate_out, pictures;
    bool objects;
    unsigned median_threshold, median_slope;
  };
  const Case cases[] = {
      {"texture (3, -1) 60 to 120", 192, 96, 60, 120, 5, false, 4, 8},
      {"objects 24 to 120", 160, 64, 24, 120, 4, true, 1, 24},
  };
  Instance& dut = bench.dut();
  dut.retain = 16;
  for (const Case& run : cases) {
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.85, 60, 40);
    memc::Settings s = post_settings(run.width, run.height, run.rate_in, run.rate_out, false);
    s.median_threshold = run.median_threshold;
    s.median_slope = run.median_slope;
    dut.commit(s);

    std::set<unsigned> alphas;
    unsigned estimated = 0, moving = 0, median = 0, occluded = 0;
    dut.sink.picture_done = [&](const memc::OutPicture& picture, const std::vector<memc::Beat>&) {
      if (picture.alpha == 0) return;
      alphas.insert(picture.alpha);
      estimated += picture.estimated;
      std::optional<memc::BlockField> blocks = dut.model->output_blocks(picture.k);
      if (!blocks) return;
      for (const memc::BlockControl& block : blocks->blocks) {
        moving += block.dx != 0 || block.dy != 0;
        median += block.median > 0;
        occluded += block.mode != memc::BlockMode::Normal;
      }
    };
    for (unsigned n = 0; n < run.pictures; ++n)
      dut.send(run.objects ? object_picture(run.width, run.height, n, 1, kObjects)
                           : texture_image(run.width, run.height, 3 * int(n), -int(n), 71));
    drain_and_check(dut);
    dut.sink.picture_done = nullptr;
    check_sequence(dut, run.rate_in, run.rate_out, run.pictures);

    unsigned between = 0;
    for (const memc::OutPicture& picture : dut.outputs) between += picture.alpha > 0;
    check(estimated == between && between > 0, "%s: %u of %u outputs between two pictures took "
          "estimated vectors in the model", run.name, estimated, between);
    check(moving > 0, "%s: no block with a nonzero vector, so the case proves nothing", run.name);
    std::string list;
    for (unsigned alpha : alphas) list += " " + std::to_string(alpha);
    note("%s: %zu outputs equal to the model, %u on estimated vectors at alphas%s; %u moving, %u "
         "median and %u occluded blocks", run.name, dut.outputs.size(), estimated, list.c_str(),
         moving, median, occluded);
  }
}

// UP-CONVERSION ACCURACY
// Alpha one half on translating textures and on the photograph panned and zoomed: luma PSNR
// against the scene rendered at the true midpoint, and the fixed-point output against the
// model's double build. The PSNR target holds, as the vector target does, from the sixth
// estimated picture of the sequence on, so it applies to the outputs made on its vectors and
// later ones. The outputs before it are printed without a target.
MEMC_TEST(upc_accuracy, 3040) {
  struct Scene {
    int vx, vy;
    bool photo;
  };
  const Scene scenes[] = {{16, -8, false}, {10, 6, false}, {10, 6, true}};
  const double zoom = 1.01;
  const unsigned width = 192, height = 96, pictures = 8, settled = 6;
  const double target_psnr = 38.0, target_share = 99.5;
  const bool ffmpeg = have_ffmpeg();
  if (!ffmpeg) note("ffmpeg is not installed, so the PSNR is computed in the harness only");
  Instance& dut = bench.dut();
  dut.retain = 16;
  std::vector<std::string> failures;
  unsigned seed = 41;

  for (const Scene& velocity : scenes) {
    char label[96];
    if (velocity.photo)
      snprintf(label, sizeof label, "photograph zoom %.2f pan (%d, %d)", zoom, velocity.vx,
               velocity.vy);
    else
      snprintf(label, sizeof label, "band %.2f (%d, %d)", kTextureBand, velocity.vx,
               velocity.vy);
    std::string folder;
    std::vector<Image> images;
    if (velocity.photo) {
      folder = render_photo(bench, "photo", width, height, velocity.vx, velocity.vy, zoom,
                            pictures, true);
      images = load_pictures(folder, width, height, pictures);
    } else {
      images = scene_pictures(bench, "translate", width, height, velocity.vx, velocity.vy, 1.0,
                              pictures, seed++, kTextureBand, true, &folder);
    }
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = post_settings(width, height, 60, 120, false);
    dut.commit(s);

    struct Measure {
      unsigned k, a;
      double psnr_harness, psnr_ffmpeg;
      unsigned within_y, within_c, samples;
    };
    std::vector<Measure> measures;
    dut.sink.picture_done = [&](const memc::OutPicture& picture,
                                const std::vector<memc::Beat>& beats) {
      if (picture.alpha != 32) return;
      std::vector<uint16_t> luma, chroma;
      for (const memc::Beat& beat : beats)
        for (unsigned i = 0; i < 4; ++i) {
          luma.push_back(beat.y[i]);
          chroma.push_back(beat.c[i]);
        }
      check(luma.size() == size_t(width) * height, "output %u holds %zu pixels", picture.k,
            luma.size());
      char name[64];
      snprintf(name, sizeof name, "/half_%04u.yuv", picture.a);
      Image truth = load_yuv(folder + name, width, height);
      Measure measure{picture.k, picture.a, psnr(luma, truth.y), NAN, 0, 0, unsigned(luma.size())};
      if (ffmpeg) {
        snprintf(name, sizeof name, "/output_%04u.gray10", picture.k);
        write_luma(folder + name, luma);
        std::string reference = folder + name + ".truth";
        write_luma(reference, truth.y);
        measure.psnr_ffmpeg = ffmpeg_psnr(folder + name, reference, width, height);
      }
      memc::OutDouble exact = dut.model->output_double(picture.k);
      check(exact.y.size() == luma.size() && exact.c.size() == chroma.size(),
            "double build of output %u holds %zu pixels", picture.k, exact.y.size());
      for (size_t i = 0; i < luma.size(); ++i) {
        measure.within_y += std::fabs(luma[i] - exact.y[i]) <= 1.0;
        measure.within_c += std::fabs(chroma[i] - exact.c[i]) <= 1.0;
      }
      measures.push_back(measure);
    };
    for (const Image& image : images) dut.send(image);
    drain_and_check(dut);
    dut.sink.picture_done = nullptr;
    check(measures.size() == pictures - 1, "%zu outputs at alpha 32, expected %u",
          measures.size(), pictures - 1);

    for (const Measure& measure : measures) {
      const double share_y = 100.0 * measure.within_y / measure.samples;
      const double share_c = 100.0 * measure.within_c / measure.samples;
      const double figure = ffmpeg ? measure.psnr_ffmpeg : measure.psnr_harness;
      const bool targeted = measure.a + 1 >= settled;
      char target[64];
      if (targeted)
        snprintf(target, sizeof target, "target >= %.0f dB", target_psnr);
      else
        snprintf(target, sizeof target, "no target before estimated picture %u", settled);
      printf("METRIC: upc_accuracy %ux%u %s, output %u between %u and %u at alpha 32: luma PSNR "
             "%.2f dB %s(harness %.2f dB, %s), within 1 LSB of the double build "
             "Y %.2f%% C %.2f%% (target >= %.1f%%)\n",
             width, height, label, measure.k, measure.a, measure.a + 1, figure,
             ffmpeg ? "from ffmpeg " : "", measure.psnr_harness, target, share_y, share_c,
             target_share);
      if (ffmpeg && std::isfinite(figure))
        check(std::fabs(figure - measure.psnr_harness) < 0.05,
              "ffmpeg gives %.3f dB, the harness %.3f dB for output %u", figure,
              measure.psnr_harness, measure.k);
      char text[160];
      if (targeted && !(figure >= target_psnr)) {
        snprintf(text, sizeof text, "%s output %u: PSNR %.2f dB, target %.0f dB", label,
                 measure.k, figure, target_psnr);
        failures.push_back(text);
      }
      if (share_y < target_share || share_c < target_share) {
        snprintf(text, sizeof text, "%s output %u: Y %.2f%% C %.2f%% within 1 LSB, target "
                 "%.1f%%", label, measure.k, share_y, share_c, target_share);
        failures.push_back(text);
      }
    }
    fflush(stdout);
  }
  if (!failures.empty()) {
    std::string text;
    for (const std::string& failure : failures) text += "\n  " + failure;
    fail("%zu targets missed:%s", failures.size(), text.c_str());
  }
}

// CO-LOCATED READS
// Regions of random textures with random motion each, and a noise picture, so many blocks
// are inconsistent and take the median. Every output against the model, and the beats of
// read ID 3 against the reads the model's blocks need by the pass rule.
MEMC_TEST(coloc, 3050) {
  const unsigned width = 192, height = 64, pictures = 5, region = 16;
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = post_settings(width, height, 60, 120, false);
  s.median_threshold = 0;
  s.median_slope = 16;
  dut.commit(s);

  // Tiles of four lines and 32 pixels, each read as six beats of each picture not passed
  ColocatedReads coloc;
  unsigned median_blocks = 0, blocks = 0, between = 0;
  dut.sink.picture_done = [&](const memc::OutPicture& picture, const std::vector<memc::Beat>&) {
    std::optional<memc::BlockField> field = dut.model->output_blocks(picture.k);
    if (!field || picture.alpha == 0) return;
    ++between;
    coloc.add(*field, picture.alpha);
    for (unsigned r = 0; r < field->rows; ++r)
      for (unsigned c = 0; c < field->columns; ++c) {
        const memc::BlockControl& block = field->blocks[r * field->columns + c];
        ++blocks;
        if (block.median > 0 || block.ramp > 0) ++median_blocks;
      }
  };

  const uint64_t beats_before = dut.dram.read_beats_by_id[3];
  const uint64_t bursts_before = dut.dram.read_bursts_by_id[3];
  const unsigned noise_at = 2;
  std::vector<std::pair<int, int>> offsets((width / region) * (height / region), {0, 0});
  for (unsigned n = 0; n < pictures; ++n) {
    Image image;
    if (n == noise_at) {
      image = noise_image(width, height, bench.rng);
    } else {
      image = texture_image(width, height, 0, 0, 101);
      for (unsigned index = 0; index < offsets.size(); ++index) {
        offsets[index].first += bench.rng.range(-12, 12);
        offsets[index].second += bench.rng.range(-8, 8);
        Image moved = texture_image(width, height, offsets[index].first, offsets[index].second,
                                    102 + index);
        const unsigned left = index % (width / region) * region;
        const unsigned top = index / (width / region) * region;
        for (unsigned row = top; row < top + region; ++row)
          for (unsigned x = left; x < left + region; ++x) {
            image.luma(x, row) = moved.luma(x, row);
            image.chroma(x, row) = moved.chroma(x, row);
          }
      }
    }
    dut.send(image);
  }
  drain_and_check(dut);
  dut.sink.picture_done = nullptr;

  const uint64_t beats = dut.dram.read_beats_by_id[3] - beats_before;
  const uint64_t bursts = dut.dram.read_bursts_by_id[3] - bursts_before;
  const unsigned outputs = unsigned(dut.outputs.size());
  printf("METRIC: coloc %ux%u 60->120: %" PRIu64 " read beats of ID 3 over %u output pictures, "
         "%.1f per output picture and %.1f per output between two pictures; %u of %u blocks "
         "took the median, %.1f%% of their pictures passed by the caches\n",
         width, height, beats, outputs, double(beats) / outputs,
         between ? double(beats) / between : 0.0, median_blocks, blocks,
         coloc.passed_percent());
  fflush(stdout);
  // The estimator follows most regions from their second picture on, so a sixth of the blocks
  // is what this content gives with every inconsistent block taking the median.
  check(median_blocks > blocks / 6, "only %u of %u blocks took the median, so the reader is "
        "barely exercised", median_blocks, blocks);
  check(beats == 6 * coloc.reads, "%" PRIu64 " read beats of ID 3, the model's blocks need %"
        PRIu64, beats, 6 * coloc.reads);
  check(coloc.passed > 0 && coloc.passed < coloc.needed, "%" PRIu64 " of %" PRIu64 " co-located "
        "pictures passed by the caches, so one of the two paths is not exercised", coloc.passed,
        coloc.needed);
  // A tile that crosses a 4 KB boundary is read as two bursts
  check(bursts * 6 >= beats && bursts * 3 <= beats, "%" PRIu64 " bursts of ID 3 for %" PRIu64
        " beats, one or two per six-beat read expected", bursts, beats);
}
