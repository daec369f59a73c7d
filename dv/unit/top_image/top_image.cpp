// Accuracy scene through the block: RF from +scene=FILE, the block's image to +image=FILE

#include <verilated.h>

#include "../../accuracy/scene.h"
#include "../../top/harness.h"

namespace top { inline namespace top_image { void test_main(Harness& h); } }

namespace {

std::string plusarg(const char* name) {
  std::string prefix = std::string(name) + "=";
  std::string match = Verilated::commandArgsPlusMatch(prefix.c_str());
  if (match.size() <= prefix.size() + 1) return "";
  return match.substr(prefix.size() + 1);
}

}  // namespace

void top::test_main(Harness& h) {
  const std::string scene_path = plusarg("scene");
  const std::string image_path = plusarg("image");
  if (scene_path.empty() || image_path.empty()) {
    h.log().error("test: +scene=FILE and +image=FILE are both needed");
    return;
  }
  scene::Scene sc;
  std::string why;
  if (!scene::read(scene_path, &sc, &why)) {
    h.log().error("test: %s", why.c_str());
    return;
  }
  if (sc.num_channels != h.num_channels()) {
    h.log().error("test: the scene has %d channels, the block %d", sc.num_channels, h.num_channels());
    return;
  }

  // Coefficients and equalizer come with the scene; no offsets or masks
  Setup s;
  for (int p = 0; p < cbf::kCoefSets; p++) {
    for (int j = 0; j < cbf::kNumTaps; j++) s.coef[p][j] = sc.params.coef[p][j];
  }
  for (int j = 0; j < 3; j++) s.eq[j] = sc.eq[j];
  s.acq_length = uint32_t(sc.length);
  h.backpressure(1);
  h.configure(s);
  h.arm();

  cbf::EnsembleParams p = sc.params;
  p.image_base = h.image_address(0);
  h.queue(p);

  // One acquisition per angle, each from its own table
  for (int a = 0; a < p.num_angles; a++) {
    Waveform wave;
    wave.table = std::make_shared<const std::vector<int16_t>>(sc.rf[size_t(a)]);
    h.acquire(1, sc.length, sc.length + 16, wave);
  }
  h.wait_records(1);
  h.expect_statuses(0, {cbf::kStatusOk});

  // The image as the block wrote it to memory
  const int columns = scene::columns(sc);
  const size_t pixels = size_t(p.row_count) * size_t(columns);
  std::vector<uint8_t> bytes(2 * pixels);
  h.dram().read(p.image_base, bytes.data(), bytes.size());
  std::vector<int16_t> image(pixels);
  size_t unwritten = 0;
  for (size_t i = 0; i < pixels; i++) {
    if (!h.dram().known(p.image_base + 2 * i)) unwritten++;
    image[i] = int16_t(uint16_t(bytes[2 * i] | bytes[2 * i + 1] << 8));
  }
  if (unwritten) {
    h.log().error("test: %zu of %zu pixels never written", unwritten, pixels);
    return;
  }
  if (!scene::write_image(image_path, p.row_count, columns, image)) {
    h.log().error("test: cannot write %s", image_path.c_str());
    return;
  }
  const cbf::Record& r = h.records()[0].record;
  h.note("top_image: " + std::to_string(p.num_angles) + " angles, " + std::to_string(p.row_count) + " rows, " +
         std::to_string(r.cycles) + " cycles in the record, " + std::to_string(r.saturated) +
         " pixels saturated, image in " + image_path);
}

static const top::TestRegistration registration("top_image", top::test_main);
