// Image of a scene file from the reference model: scene_image SCENE IMAGE

#include <cstdio>
#include <string>
#include <vector>

#include "cbf_model.h"
#include "scene.h"

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: %s SCENE IMAGE\n", argv[0]);
    return 2;
  }
  scene::Scene s;
  std::string error;
  if (!scene::read(argv[1], &s, &error)) {
    std::fprintf(stderr, "%s\n", error.c_str());
    return 1;
  }

  // Capture with no offset or mask, as the test programs the block
  cbf::CaptureSet set{};
  for (int j = 0; j < 3; j++) set.eq[j] = s.eq[j];
  set.length = s.length;
  std::vector<cbf::Acquisition> acquisitions;
  uint32_t capture_saturated = 0;
  for (const auto& raw : s.rf) {
    uint32_t saturated = 0;
    acquisitions.push_back(cbf::capture(set, raw, s.length, s.num_channels, &saturated));
    capture_saturated += saturated;
  }

  std::vector<const cbf::Acquisition*> angles;
  for (const auto& a : acquisitions) angles.push_back(&a);
  uint32_t output_saturated = 0;
  std::vector<int16_t> image = cbf::beamform(s.params, angles, s.num_channels, &output_saturated);
  if (!scene::write_image(argv[2], s.params.row_count, scene::columns(s), image)) {
    std::fprintf(stderr, "cannot write %s\n", argv[2]);
    return 1;
  }
  std::printf("scene_image: %d rows, %u samples and %u pixels saturated\n", s.params.row_count, capture_saturated,
              output_saturated);
  return 0;
}
