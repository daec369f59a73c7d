// Scene files of the accuracy runs, read by the scene driver and the top-level image test
#pragma once

#include <cstdint>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "cbf_model.h"

namespace scene {

struct Scene {
  int num_channels = 0;
  int length = 0;
  cbf::EnsembleParams params{};
  int16_t eq[3]{};
  std::vector<std::vector<int16_t>> rf;  // per angle, [row * num_channels + channel]
};

// Columns of the scene's image: one per element, or two at half pitch
inline int columns(const Scene& s) { return s.num_channels << s.params.pitch; }

namespace detail {

inline bool fail(std::string* error, const std::string& why) {
  if (error) *error = why;
  return false;
}

}  // namespace detail

// Reads a scene; on failure returns false with the reason in *error
inline bool read(const std::string& path, Scene* s, std::string* error) {
  using detail::fail;
  std::ifstream in(path);
  if (!in) return fail(error, "cannot open " + path);
  *s = Scene{};
  cbf::EnsembleParams& p = s->params;
  int angles_seen = 0, coef_sets_seen = 0;
  bool have_window = false, have_eq = false;
  std::string line;
  int line_number = 0;
  auto where = [&path, &line_number] { return path + ":" + std::to_string(line_number) + ": "; };

  while (std::getline(in, line)) {
    line_number++;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string key;
    fields >> key;
    long long v = 0;

    if (key == "channels") {
      fields >> s->num_channels;
    } else if (key == "length") {
      fields >> s->length;
    } else if (key == "angles") {
      fields >> p.num_angles;
    } else if (key == "k") {
      fields >> v;
      p.k = uint32_t(v);
    } else if (key == "fnum") {
      fields >> v;
      p.fnum = uint32_t(v);
    } else if (key == "t0") {
      fields >> p.t0;
    } else if (key == "first_row") {
      fields >> p.first_row;
    } else if (key == "row_count") {
      fields >> p.row_count;
    } else if (key == "out_shift") {
      fields >> p.out_shift;
    } else if (key == "pitch") {
      fields >> p.pitch;
      if (!fields.fail() && p.pitch != 0 && p.pitch != 1) return fail(error, where() + "pitch must be 0 or 1");
    } else if (key == "angle") {
      int a = -1;
      fields >> a;
      if (a != angles_seen || a >= cbf::kMaxAngles) return fail(error, where() + "angles out of order");
      fields >> p.sin_code[a] >> p.cos_code[a];
      angles_seen++;
    } else if (key == "window") {
      for (auto& w : p.window) {
        fields >> v;
        w = uint16_t(v);
      }
      have_window = true;
    } else if (key == "eq") {
      for (auto& c : s->eq) {
        fields >> v;
        c = int16_t(v);
      }
      have_eq = true;
    } else if (key == "coef") {
      int set = -1;
      fields >> set;
      if (set != coef_sets_seen || set >= cbf::kCoefSets) return fail(error, where() + "coefficient sets out of order");
      for (auto& c : p.coef[set]) {
        fields >> v;
        c = int16_t(v);
      }
      std::string extra;
      if (!fields.fail()) {
        if (fields >> extra) return fail(error, where() + "more coefficients than taps");
        fields.clear(std::ios::eofbit);
      }
      coef_sets_seen++;
    } else if (key == "rf") {
      // The angle's rows follow, one line of num_channels samples each
      int a = -1;
      fields >> a;
      if (a != int(s->rf.size()) || s->num_channels <= 0 || s->length <= 0) {
        return fail(error, where() + "RF block out of order or before its sizes");
      }
      std::vector<int16_t> samples(size_t(s->length) * size_t(s->num_channels));
      for (int row = 0; row < s->length; row++) {
        if (!std::getline(in, line)) return fail(error, path + ": RF of angle " + std::to_string(a) + " cut short");
        line_number++;
        std::istringstream values(line);
        for (int c = 0; c < s->num_channels; c++) {
          if (!(values >> v) || v < -8192 || v > 8191) return fail(error, where() + "bad RF sample");
          samples[size_t(row) * size_t(s->num_channels) + size_t(c)] = int16_t(v);
        }
      }
      s->rf.push_back(std::move(samples));
      continue;
    } else {
      return fail(error, where() + "unknown key '" + key + "'");
    }
    if (fields.fail()) return fail(error, where() + "missing or malformed value");
  }

  if (s->num_channels != 16 && s->num_channels != 128) return fail(error, path + ": channels must be 16 or 128");
  if (p.num_angles < 1 || p.num_angles > cbf::kMaxAngles || angles_seen != p.num_angles ||
      int(s->rf.size()) != p.num_angles) {
    return fail(error, path + ": angle lines or RF blocks do not match the angle count");
  }
  if (!have_window || !have_eq || coef_sets_seen != cbf::kCoefSets) {
    return fail(error, path + ": window, equalizer or coefficient sets missing");
  }
  return true;
}

// Image as text: "rows columns", then one line of pixels per row
inline bool write_image(const std::string& path, int rows, int columns, const std::vector<int16_t>& pixels) {
  std::ofstream out(path);
  if (!out) return false;
  out << rows << ' ' << columns << '\n';
  for (int i = 0; i < rows; i++) {
    for (int c = 0; c < columns; c++) out << (c ? " " : "") << pixels[size_t(i) * size_t(columns) + size_t(c)];
    out << '\n';
  }
  return bool(out);
}

}  // namespace scene
