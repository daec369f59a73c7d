// DPI glue of the summing network test: the model's column membership

#include "../../model/cbf_model.h"

extern "C" int tb_in_column(int channels, int pitch, int element, int column) {
  cbf::EnsembleParams p{};
  p.num_angles = 1;
  p.cos_code[0] = 1 << 21;
  p.k = 1 << 14;
  p.fnum = 16;
  p.pitch = pitch;
  const cbf::Derived d = cbf::derive(p, channels);
  return cbf::in_columns(d, element, column) ? 1 : 0;
}
