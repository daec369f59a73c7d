// Top-level harness: transactors around the block, checked against cbf::Block
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_memory.h"
#include "cbf_block.h"
#include "cbf_model.h"
#include "common.h"
#include "fiber.h"
#include "frame_source.h"

namespace top {

// Where software puts its rings and what it writes before arming
struct Setup {
  uint64_t acq_base = 0x37'4000'0000ull;
  uint64_t desc_base = 0x21'8000'3000ull;
  uint64_t cpl_base = 0x21'9000'5000ull;
  uint32_t desc_size = 16;
  uint32_t cpl_size = 8;
  uint32_t acq_length = 256;
  uint32_t irq_enable = 0x1F;
  int16_t coef[cbf::kCoefSets][cbf::kNumTaps]{};
  int16_t eq[3] = {1024, 0, 0};
  std::vector<int16_t> offset;  // per channel, empty for all zero
  uint32_t mask[4]{};
};

// Handshakes on every channel of both ports up to a cycle
struct ChannelCounts {
  uint64_t cycle = 0;
  uint64_t rf[kNumChannels]{};
  uint64_t img[kNumChannels]{};
};

// Highest share of a channel's cycles that the streamed use cases may take
constexpr double kMaxChannelUse = 0.70;

// One record as the block wrote it, with the model's verdict
struct RecordSeen {
  cbf::Record record;
  uint64_t cycle = 0;
  uint64_t data_cycle = 0;  // of its data beat
  ChannelCounts channels;  // when the record's write response arrived
  bool image_checked = false;
  bool write_failed = false;  // answered with an error response, so never in memory
};

// Port events as a test may watch them: "aw", "w", "b", "ar", "r" (each read beat)
struct PortEvent {
  const char* kind;
  bool rf;  // RF port, else image port
  const Burst* burst;
  uint64_t addr;  // beat address for "w" and "r", else the burst address
  uint64_t cycle;
};

// Raised inside the test body when a wait can never end; caught at the body's top
struct TestAbort {
  std::string why;
};

class Harness : public AxiPort::Hooks {
 public:
  Harness(int num_channels, int num_depths, uint64_t seed);

  // Test body (runs on the fiber)
  void wait_cycles(uint64_t n);
  void wait_until(const char* what, uint64_t timeout, std::function<bool()> condition);
  // done_cycle, when given, takes the cycle in which the read completed
  uint32_t read(uint32_t addr, bool check = true, uint64_t* done_cycle = nullptr);
  void write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF);
  void post_write(uint32_t addr, uint32_t data);

  Setup standard_setup();
  void backpressure(int level);
  // Random stalls on every channel, light enough for capture at the full frame rate
  void stream_backpressure();
  void configure(const Setup& s);
  void write_coefficients(const int16_t coef[cbf::kCoefSets][cbf::kNumTaps]);
  void arm(bool enable = true);
  void arm_begin(bool enable = true);
  void arm_finish();
  void set_enable(bool enable);
  uint16_t queue(const cbf::EnsembleParams& p, bool irq = false, uint32_t user = 0);
  uint16_t queue_raw(const uint8_t bytes[512]);

  void acquire(int count, int rows, int period, const Waveform& wave = Waveform{}, bool fill_valid = false,
               std::function<void(int)> on_begin = nullptr);
  void idle_frames(int frames, bool valid = false, bool start = false);
  void wait_frames(uint64_t timeout = 20'000'000);
  void wait_records(size_t count, uint64_t timeout = 20'000'000);
  void quiesce(uint64_t quiet = 4000, uint64_t timeout = 20'000'000);
  void check_registers();
  void check_memory();
  void check_irq();

  // Channel use between two counts, each channel's handshakes over the cycles between,
  // noted for the summary. With check set, a use above kMaxChannelUse is an error.
  ChannelCounts channel_counts() const;
  void channel_use(const ChannelCounts& from, const ChannelCounts& to, const std::string& label, bool check = true);

  // Last capture write response of a record's captured acquisitions, 0 when none
  uint64_t acquisitions_written(const cbf::Record& r) const;

  // What the test set out to provoke, checked on the records seen from `first` on
  void expect_statuses(size_t first, const std::vector<int>& statuses);

  // start_after: a frame with a start in the first frame-clock cycle after the release
  void core_reset(int cycles = 8, bool start_after = false);
  void frame_reset(int frames = 6);

  // Registers whose value depends on clock-crossing timing after some event
  void uncheck_register(uint32_t addr) { unchecked_.insert(addr); }

  // ACQ_FREE is predicted exactly only while the ring is still: no start frame, register
  // write, record or reset for kRingStillCycles. Every read is checked against the model's
  // ranges and against FREE_MIN <= FREE <= 64.
  static constexpr uint64_t kRingStillCycles = 1000;
  struct AcqFree {
    uint32_t free;
    uint32_t min;
    bool still;  // read while the ring was still
  };
  bool ring_still() const { return now_ >= last_ring_event_ + kRingStillCycles; }
  void wait_ring_still(uint64_t timeout = 2'000'000);
  AcqFree read_acq_free();

  // Parts the tests reach into
  cbf::Block& model() { return model_; }
  AxiPort& rf() { return rf_; }
  AxiPort& img() { return img_; }
  ApbDriver& apb() { return apb_; }
  const cbf::Memory& dram() const { return dram_; }
  FrameSource& frames() { return frames_; }
  Log& log() { return log_; }
  Rng& rng() { return rng_; }
  const Setup& setup() const { return setup_; }
  const std::vector<RecordSeen>& records() const { return records_; }
  uint64_t cycle() const { return now_; }
  int num_channels() const { return num_channels_; }
  int num_depths() const { return num_depths_; }
  bool small() const { return num_channels_ == 16; }
  uint64_t slot_address(int slot) const { return setup_.acq_base + uint64_t(slot) * (1u << 20); }
  uint64_t image_address(int index) const { return 0x45'0000'0000ull + uint64_t(index) * (2u << 20); }
  // Bytes of one image row: 2 per grid column, twice as many columns at half pitch
  uint64_t image_row_bytes(const cbf::EnsembleParams& p) const {
    return uint64_t(p.pitch == 1 ? 2 * num_channels_ : num_channels_) * 2;
  }
  // Twelve image buffers in turn, for tests that never have more in flight
  uint64_t next_image() { return image_address(next_image_++ % 12); }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }
  // For a harness self-test against a stand-in for the block
  void set_address_checks(bool on) { address_checks_ = on; }
  void set_final_checks(bool on) { final_checks_ = on; }
  void set_model_registers(bool on) { model_registers_ = on; }
  void note(const std::string& line) { notes_.push_back(line); }
  void notef(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void watch(std::function<void(const PortEvent&)> observer) { observer_ = std::move(observer); }
  bool in_completion_ring(uint64_t addr) const { return in_cpl_ring(addr); }
  // Descriptor index of the image holding addr, or -1
  int image_owner(uint64_t addr) const {
    const ImageRegion* r = region_of(addr);
    return r ? int(r->desc_index) : -1;
  }
  uint64_t start_frame_cycle() const { return start_frame_cycle_; }

  // Simulator side
  void start(std::function<void(Harness&)> body);
  int core_cycle(const uint32_t* apb_out, const AxiOut& rf, const AxiOut& img);
  Frame frame_cycle();
  const int16_t* frame_data() const { return frames_.data(); }
  bool core_reset_driven() const { return !rst_next_; }
  const AxiIn& rf_drive() const { return rf_.drive(); }
  const AxiIn& img_drive() const { return img_.drive(); }
  const ApbPins& apb_pins() const { return apb_.pins(); }

  // AXI hooks
  void aw_accepted(AxiPort& port, const Burst& b) override;
  void w_written(AxiPort& port, const Burst& b, uint64_t addr, const uint8_t* bytes) override;
  void b_done(AxiPort& port, const Burst& b) override;
  void ar_accepted(AxiPort& port, const Burst& b) override;
  void r_beat(AxiPort& port, const Burst& b) override;

 private:
  struct ImageRegion {
    uint64_t base;
    uint64_t bytes;
    uint16_t desc_index;
  };

  void body_wrapper();
  void final_checks();
  void model_warnings(const char* where);
  void apb_done_write(uint32_t addr, uint32_t data, uint32_t strobe, bool slverr);
  void check_acq_free(uint32_t data);
  uint32_t apb_done_read(uint32_t addr, uint32_t data, bool slverr, bool check);
  void on_record(uint64_t addr, const uint8_t* bytes, bool failed);
  void notify(const char* kind, AxiPort& port, const Burst& b, uint64_t addr);
  void check_image(const cbf::RecordResult& res, uint8_t status);
  void check_slots(const cbf::Record& r);
  void track_frame(bool valid, bool start);
  bool in_cpl_ring(uint64_t addr) const;
  const ImageRegion* region_of(uint64_t addr) const;
  bool quiet() const;
  bool first_core_edge_after(uint64_t frame_edge, uint64_t* core_edge) const;
  uint64_t progress() const;
  std::vector<uint32_t> register_list() const;
  void summary();

  int num_channels_;
  int num_depths_;
  int row_bytes_;
  uint64_t seed_;
  Log log_;
  Rng rng_;
  cbf::Block model_;
  cbf::Memory dram_;
  AxiPort rf_;
  AxiPort img_;
  ApbDriver apb_;
  FrameSource frames_;
  Fiber fiber_;
  std::function<void(Harness&)> body_;

  uint64_t now_ = 0;
  bool rst_level_ = false;  // i_rst_n as the block sees it at this edge
  bool rst_next_ = false;   // i_rst_n driven for the next edge
  int reset_edges_ = 0;
  bool irq_level_ = false;
  bool irq_reset_reported_ = false;
  bool frame_rst_driven_ = false;
  uint64_t last_frame_cycle_ = 0;

  // Frame-clock edges placed on the core clock. The last edge lies between phase_low_ and
  // phase_high_ time units after core edge frame_edge_core_.
  uint64_t frame_edges_ = 0;
  uint64_t frame_edge_core_ = 0;
  int64_t phase_low_ = 0;
  int64_t phase_high_ = 0;
  uint64_t released_frame_ = 0;  // frame edge that last ended a frame reset
  uint64_t released_core_ = 0;   // now_ when it was driven

  std::function<bool()> wake_;
  uint64_t deadline_ = 0;
  uint64_t wait_start_ = 0;
  const char* waiting_for_ = nullptr;
  bool timed_out_ = false;
  bool finished_ = false;
  bool aborted_ = false;
  uint64_t watchdog_ = 400'000;
  int result_ = 0;
  bool address_checks_ = true;
  bool final_checks_ = true;
  bool model_registers_ = true;

  Setup setup_;
  uint32_t desc_tail_ = 0;
  uint32_t cpl_tail_ = 0;
  uint64_t queued_ = 0;
  std::vector<ImageRegion> regions_;
  std::map<uint64_t, int> image_writes_;  // 64-byte beat address -> writes
  std::map<int, int> slot_writes_;        // slot -> capture bursts awaiting a response
  std::map<uint16_t, int> image_bursts_;  // descriptor index -> image bursts awaiting a response
  std::vector<RecordSeen> records_;
  std::set<uint32_t> unchecked_;
  std::vector<std::string> notes_;
  std::function<void(const PortEvent&)> observer_;
  bool hold_posts_ = false;
  std::vector<std::pair<uint32_t, uint32_t>> held_posts_;
  std::map<uint64_t, std::vector<uint8_t>> record_beats_;  // completion entry -> bytes as written
  std::map<uint64_t, uint64_t> record_beat_cycles_;        // completion entry -> cycle of its data beat
  std::map<int, uint64_t> slot_written_;                   // slot -> last capture write response
  int records_in_flight_ = 0;  // record bursts between AW and B
  uint64_t last_ring_event_ = 0;
  bool read_still_ = false;  // the last ACQ_FREE read was taken while the ring was still

  // Start frame planned for the first frame-clock cycle after a core reset
  bool start_on_release_ = false;
  uint64_t release_edge_ = 0;
  uint64_t start_frame_cycle_ = 0;

  // Acquisition rows as the frame side saw them, for the slot compare
  std::map<std::pair<uint32_t, uint32_t>, int> acq_rows_;
  bool track_in_acq_ = false;
  std::pair<uint32_t, uint32_t> track_key_{0, 0};
  uint32_t track_epoch_ = 0;
  uint32_t track_seq_ = 0;

  int next_image_ = 0;
  uint64_t pixels_checked_ = 0;
  uint64_t register_reads_checked_ = 0;
  uint64_t slot_bytes_checked_ = 0;
};

// Test bodies by name, one chosen per run with +test=NAME. Every test file declares
// its test_main in an inline namespace named after the test, so that all the bodies
// link into one testbench.
using TestBody = void (*)(Harness& h);
struct TestRegistration {
  TestRegistration(const char* name, TestBody body);
};
const std::string& test_name();

// Interpolation and equalizer file named on the command line
const std::string& coefficient_file();

// Performance counters, read without checking against the model, PERF_CYCLES first
struct Perf {
  uint32_t cycles, busy, starved, angles, stall_rows, stall_out, stall_delay, idle;
};
Perf read_perf(Harness& h, uint64_t* cycles_done = nullptr);

// Checks of the arming and the records
// STATUS.ARMED and ARMING as `bits`, and the epoch number. With check set, the STATUS
// read is compared with the model as well.
void expect_arming_status(Harness& h, uint32_t bits, uint32_t epoch, const char* when, bool check = false);
// Record `index` in its epoch (the low 8 bits) at first sequence number first_seq, with
// its status and write outcome, and its image compared exactly when the status is OK
void expect_record(Harness& h, size_t index, uint32_t epoch, uint32_t first_seq, int status = cbf::kStatusOk,
                   bool write_failed = false);
// The setup's table with every tap moved by up to spread codes
void perturbed_coefficients(const Setup& s, Rng& rng, int spread, int16_t (&table)[cbf::kCoefSets][cbf::kNumTaps]);

// Helpers for descriptors
cbf::EnsembleParams default_params(int num_angles, uint64_t image_base);
// The listed angles, on the default grid cut to `rows`
cbf::EnsembleParams angle_params(uint64_t image_base, const std::vector<double>& degrees, int rows,
                                 int out_shift = 2);
// Angles from first_degrees in equal steps, on the default grid cut to `rows`
cbf::EnsembleParams fan_params(uint64_t image_base, int num_angles, int rows, double first_degrees,
                               double step_degrees, int out_shift = 2);
// The eight angles of the streamed use cases at K = 4 and F-number 1
cbf::EnsembleParams eight_angle_params(uint64_t image_base, int rows);
void set_angle(cbf::EnsembleParams& p, int angle, double degrees);
void hann_window(cbf::EnsembleParams& p);
bool load_coefficients(const std::string& path, Setup* s);

}  // namespace top
