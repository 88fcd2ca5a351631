// Runs the C++ harness in a thread of its own and trades port values with memc_gls_top at each eval().
#include <condition_variable>
#include <cstdio>
#include <cstring>
#include <mutex>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "Vmemc_tb_top.h"
#include "svdpi.h"

int memc_harness_main(int argc, char** argv);

namespace {

// BIT PACKING
template <typename T>
bool get_bit(const T& value, unsigned bit) {
  return (uint64_t(value) >> bit) & 1;
}
template <std::size_t Words>
bool get_bit(const VlWide<Words>& value, unsigned bit) {
  return (value[bit / 32] >> (bit % 32)) & 1;
}
template <typename T>
void set_bit(T& value, unsigned bit, bool level) {
  if (level) value = T(value | (T(1) << bit));
}
template <std::size_t Words>
void set_bit(VlWide<Words>& value, unsigned bit, bool level) {
  if (level) value[bit / 32] |= 1u << (bit % 32);
}
template <typename T>
void clear(T& value) {
  value = 0;
}
template <std::size_t Words>
void clear(VlWide<Words>& value) {
  for (std::size_t word = 0; word < Words; ++word) value[word] = 0;
}

template <typename T>
void pack(std::vector<uint32_t>& words, unsigned& offset, const T& value, unsigned width) {
  for (unsigned bit = 0; bit < width; ++bit, ++offset)
    if (get_bit(value, bit)) words[offset / 32] |= 1u << (offset % 32);
}

template <typename T>
void unpack(const std::vector<uint32_t>& words, unsigned& offset, T& value, unsigned width) {
  clear(value);
  for (unsigned bit = 0; bit < width; ++bit, ++offset)
    set_bit(value, bit, (words[offset / 32] >> (offset % 32)) & 1);
}

#define MEMC_GLS_WIDTH(name, width) +width
constexpr unsigned kInputBits = 0 MEMC_GLS_INPUTS(MEMC_GLS_WIDTH);
constexpr unsigned kOutputBits = 0 MEMC_GLS_OUTPUTS(MEMC_GLS_WIDTH);
constexpr unsigned kInputWords = (kInputBits + 31) / 32;
constexpr unsigned kOutputWords = (kOutputBits + 31) / 32;

// HANDOVER
// Exactly one side runs at a time. The harness waits in eval() while the
// simulator applies its inputs, and the simulator waits in memc_gls_inputs()
// while the harness runs.
struct Handover {
  std::mutex mutex;
  std::condition_variable wake;
  bool inputs_due = false, outputs_due = false, finished = false;
  bool unknown = false, assertions = true;
  std::vector<uint32_t> inputs = std::vector<uint32_t>(kInputWords);
  std::vector<uint32_t> outputs = std::vector<uint32_t>(kOutputWords);
  std::thread harness;
  int status = 1;
  std::vector<std::string> arguments;
};

Handover handover;

void run_harness() {
  std::vector<char*> argv;
  for (std::string& argument : handover.arguments) argv.push_back(&argument[0]);
  argv.push_back(nullptr);
  const int status = memc_harness_main(int(argv.size()) - 1, argv.data());
  fflush(stdout);
  std::lock_guard<std::mutex> lock(handover.mutex);
  handover.status = status;
  handover.finished = true;
  handover.wake.notify_all();
}

}  // namespace

// HARNESS SIDE
Vmemc_tb_top::Vmemc_tb_top(VerilatedContext* context, const char*)
    : context_(context), inputs_(kInputWords), outputs_(kOutputWords) {}

#define MEMC_GLS_PACK(name, width) pack(inputs_, offset, name, width);
#define MEMC_GLS_UNPACK(name, width) unpack(outputs_, offset, name, width);

void Vmemc_tb_top::eval() {
  std::fill(inputs_.begin(), inputs_.end(), 0);
  unsigned offset = 0;
  MEMC_GLS_INPUTS(MEMC_GLS_PACK)

  bool unknown = false;
  {
    std::unique_lock<std::mutex> lock(handover.mutex);
    handover.inputs = inputs_;
    handover.assertions = context_->assertOn();
    handover.inputs_due = true;
    handover.wake.notify_all();
    handover.wake.wait(lock, [] { return handover.outputs_due; });
    handover.outputs_due = false;
    outputs_ = handover.outputs;
    unknown = handover.unknown;
  }

  offset = 0;
  MEMC_GLS_OUTPUTS(MEMC_GLS_UNPACK)
  if (unknown) context_->gotError(true);
}

// SIMULATOR SIDE
extern "C" void memc_gls_start(const char* options, int input_bits, int output_bits) {
  if (unsigned(input_bits) != kInputBits || unsigned(output_bits) != kOutputBits) {
    printf("ERROR: memc_gls_top packs %d input and %d output bits, the harness %u and %u\n",
           input_bits, output_bits, kInputBits, kOutputBits);
    handover.finished = true;
    return;
  }
  handover.arguments = {"memc_gls"};
  std::istringstream words(options);
  for (std::string word; words >> word;) handover.arguments.push_back(word);
  handover.harness = std::thread(run_harness);
}

// Returns 0 once the harness has ended, else the inputs of the next eval() and
// 1 with the harness's assertions on or 2 with them off
extern "C" int memc_gls_inputs(svBitVecVal* values) {
  std::unique_lock<std::mutex> lock(handover.mutex);
  handover.wake.wait(lock, [] { return handover.inputs_due || handover.finished; });
  if (!handover.inputs_due) return 0;
  handover.inputs_due = false;
  for (unsigned word = 0; word < kInputWords; ++word) values[word] = handover.inputs[word];
  return handover.assertions ? 1 : 2;
}

// An x or z output bit reaches the harness as 1. unknown fails the harness at this eval().
extern "C" void memc_gls_outputs(const svLogicVecVal* values, int unknown) {
  std::lock_guard<std::mutex> lock(handover.mutex);
  for (unsigned word = 0; word < kOutputWords; ++word)
    handover.outputs[word] = values[word].aval | values[word].bval;
  if (kOutputBits % 32) handover.outputs[kOutputWords - 1] &= (1u << (kOutputBits % 32)) - 1;
  handover.unknown = unknown != 0;
  handover.outputs_due = true;
  handover.wake.notify_all();
}

extern "C" int memc_gls_status() {
  if (handover.harness.joinable()) handover.harness.join();
  return handover.status;
}
