#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <map>
#include <unordered_set>
#include <vector>

#include "apb_master.h"
#include "axi_master.h"
#include "mem_slave.h"
#include "sbk_model.h"
#include "scoreboard.h"
#include "tb_env.h"

class Vsbk_llc;
class VerilatedContext;

#ifndef SBK_NUM_BANKS
#define SBK_NUM_BANKS 4
#endif
#ifndef SBK_NUM_WAYS
#define SBK_NUM_WAYS 16
#endif
#ifndef SBK_SETS_PER_BANK
#define SBK_SETS_PER_BANK 256
#endif
#ifndef SBK_MSHRS_PER_BANK
#define SBK_MSHRS_PER_BANK 16
#endif
#ifndef SBK_UMON_SAMPLED_SETS
#define SBK_UMON_SAMPLED_SETS 32
#endif
#ifndef SBK_NUM_PARTITIONS
#define SBK_NUM_PARTITIONS 16
#endif
#ifndef SBK_PF_STREAMS
#define SBK_PF_STREAMS 8
#endif

namespace sbk {

constexpr int kNumPorts = 5;

// check bits of the data word code and of the tag entry code, built from the
// column rules of the interface specification (Error correction and scrubbing, Codes)
uint8_t secded64_check(uint64_t data);
uint8_t secded_tag_check(uint64_t data, int width);

struct Build {
  int num_banks = SBK_NUM_BANKS;
  int num_ways = SBK_NUM_WAYS;
  int sets_per_bank = SBK_SETS_PER_BANK;
  int mshrs_per_bank = SBK_MSHRS_PER_BANK;
  int umon_sampled_sets = SBK_UMON_SAMPLED_SETS;
  int num_partitions = SBK_NUM_PARTITIONS;
  int pf_streams = SBK_PF_STREAMS;
  std::string name() const;
};

class Harness {
 public:
  Harness(int argc, char** argv, uint64_t seed);
  ~Harness();

  Env env;
  Build build;
  // the value of +name=value on the command line, or null
  const char* plusarg(const char* name) const;
  ErrorInjector errors;
  std::unique_ptr<MemSlave> mem;
  std::unique_ptr<ApbMaster> apb;
  std::array<std::unique_ptr<AxiMaster>, kNumPorts> ports;
  std::unique_ptr<Scoreboard> sb;
  std::unique_ptr<CacheModel> model;
  std::unique_ptr<PrefetchModel> pf;

  // clock and reset
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  bool drain(uint64_t limit = 400000);
  bool quiesce(uint64_t quiet = 64, uint64_t limit = 100000);
  bool reset(int cycles = 8);
  bool hung() const { return hung_; }
  bool failed() const { return env.failures > 0; }
  uint64_t init_done_cycle() const { return init_done_cycle_; }
  uint64_t reset_release_cycle() const { return reset_release_cycle_; }
  uint64_t first_ready_cycle() const { return first_ready_cycle_; }
  uint64_t first_addr_ready_cycle() const { return first_addr_ready_cycle_; }
  uint64_t watchdog = 20000;
  // outputs in the first cycle of a reset are checked by the reset tests alone,
  // so that one finding does not fail every test
  bool check_first_reset_cycle = false;
  // The masters and the memory model drive the first cycle of the next reset as if rst_n were
  // still high, as logic with registered outputs on the same synchronous reset does, so the block
  // sees valids and an APB access phase in the cycle rst_n falls. Cleared by reset().
  bool hold_first_reset_cycle = false;
  std::string coverage_file;

  // registers
  uint32_t reg_read(uint32_t addr);
  void reg_write(uint32_t addr, uint32_t data);
  void reg_read_async(uint32_t addr, std::function<void(uint32_t, bool, uint64_t)> done);
  void reg_write_async(uint32_t addr, uint32_t data);
  void write_mask(int partition, uint32_t mask);  // shadow register and model
  void commit_masks();

  // traffic
  TxnPtr make_read(int port, int id, int user, const AxiBurst& b, bool lock = false);
  TxnPtr make_write(int port, int id, int user, const AxiBurst& b, bool lock = false);
  void fill_write(AxiTxn& t, bool sparse);
  void issue(const TxnPtr& t);
  bool busy() const;
  int outstanding() const;
  uint64_t responses() const { return responses_; }

  // checking in free order: the scoreboard for data, a plausibility rule for responses
  bool check_data = true;
  bool check_responses = true;

  // checking in model order: one transaction at a time, data, responses and
  // downstream traffic predicted by the model
  bool exact_read(int port, int id, int user, const AxiBurst& b, bool lock = false, ReadResult* out = nullptr);
  bool exact_write(int port, int id, int user, const AxiBurst& b, const std::vector<std::array<uint8_t, 16>>& data,
                   const std::vector<uint16_t>& strobes, bool lock = false, WriteResult* out = nullptr);
  bool exact_line_read(int port, int id, int user, uint64_t line, Outcome* outcome = nullptr);
  bool exact_line_write(int port, int id, int user, uint64_t line, uint64_t strobe, Outcome* outcome = nullptr);
  uint64_t exact_ops = 0;

  // Model order with prefetching on. Prefetch fills install lines and evict others that the
  // model does not know of, so its victims and downstream traffic are not compared. Data and
  // responses still are, and every write sent downstream must carry the line as the model holds
  // it, before or after the operation. A fill of a line that the operation does not request is a
  // prefetch, and it must lie in the window of a trigger of the model's stream tables.
  bool prefetch_order = false;
  bool check_prefetch_writes(size_t log_mark, const std::map<uint64_t, LineData>& before, const std::string& what);
  uint64_t prefetch_fills_seen = 0;

  // Port line requests of each partition below NUM_PARTITIONS, counted at their address
  // handshake, and the model's stream tables trained in that order. The tables match the block's
  // only where each port pushes its line requests in address order, as it does with reads alone
  // or with one transaction at a time.
  std::array<uint64_t, 16> demand_lines{};
  uint64_t demand_reads = 0;
  uint64_t demand_writes = 0;
  // lines that a trigger of the model may send, over the whole run
  std::unordered_set<uint64_t> pf_window;
  uint64_t pf_triggers = 0;
  void train_prefetcher(const AxiTxn& t);

  // Set indices at or above SETS_PER_BANK carry on into the tag, so a test written for 256 sets
  // still gets distinct lines, and lines of one set index share a set, in a smaller build.
  uint64_t line_in(int bank, int set, uint64_t tag) const {
    const int sets = build.sets_per_bank;
    return model->line_at(bank, set % sets, tag * uint64_t(256 / sets) + uint64_t(set / sets));
  }
  Vsbk_llc* dut() { return dut_; }
  void set_reset_hook(std::function<void()> fn) { after_release_ = fn; }
  bool compare_downstream(size_t log_mark, const std::string& what);
  bool compare_ops(size_t log_mark, const std::vector<DownOp>& want, const std::string& what);
  void print_result(const char* name, double value, const char* unit, const char* rule, bool pass);
  std::string status_line() const;

  // lock and maintenance commands; the wait polls the status register until DONE is set and BUSY
  // clear, and fails the run after limit cycles
  void start_lock(int cmd, int partition, uint64_t start = 0, uint64_t end = 0);
  void start_maint(int op, int scope, uint32_t target, uint64_t start = 0, uint64_t end = 0);
  static uint32_t maint_target(int partition, int bank, int set, int way);
  bool wait_done(uint32_t status_offset, uint64_t limit, const char* what);
  bool lock_command(int cmd, int partition, uint64_t start = 0, uint64_t end = 0, uint64_t limit = 50000);
  bool maint_command(int op, int scope, uint32_t target, uint64_t start = 0, uint64_t end = 0,
                     uint64_t limit = 50000);

  // register checks against values the test or the model computed
  bool expect_reg(uint32_t addr, uint32_t want, const char* what);
  // OCC, HIT, MISS and WB of every partition, after the counters have settled
  bool check_counters(const char* what);
  // ERR_INFO, ERR_ADDR, both counts and IRQ_STATUS (EPOCH left out unless asked for)
  bool check_error_log(const char* what, bool with_epoch = false);

  // tag and data arrays through the SRAM macro models; the bit placement inside a row, which the
  // architecture manual leaves open, is stated in harness.cpp ahead of find_arrays()
  bool arrays_found() const { return array_error_.empty(); }
  const std::string& array_error() const { return array_error_; }
  int tag_data_bits() const;
  int tag_entry_bits() const { return tag_data_bits() + 7; }
  bool flip_tag_bit(int bank, int set, int way, int bit);
  bool flip_data_bit(int bank, int set, int way, int word, int bit);
  uint64_t tag_entry(int bank, int set, int way);
  uint64_t data_word(int bank, int set, int way, int word, int* check = nullptr);
  // one cell of a data word, bits 64 to 71 the check bits; -1 when there is no such cell
  int data_bit(int bank, int set, int way, int word, int bit);
  // a stuck cell is written back to its value after every clock edge
  bool stick_tag_bit(int bank, int set, int way, int bit, int value);
  bool stick_data_bit(int bank, int set, int way, int word, int bit, int value);
  void release_stuck() { stuck_.clear(); }
  // empty when the row holds the encoding of the line, else what differs
  std::string check_data_row(int bank, int set, int way, const LineData& line);
  std::string check_tag_row(int bank, int set);

  // every cycle after the clock edge
  std::function<void()> on_cycle;
  // a run that reaches this cycle count fails, whatever it is waiting for
  uint64_t cycle_limit = 20000000;
  // a line with the cycle count every this many cycles, none when 0
  uint64_t progress_interval = 0;

 private:
  struct Macro {
    void* scope = nullptr;
    int rows = 0;
    int width = 0;
  };
  struct CellRef {
    const Macro* macro;
    int row;
    int bit;
  };
  struct StuckCell {
    CellRef cell;
    int value;
  };
  void find_arrays();
  bool tag_cell(int bank, int set, int way, int bit, CellRef& out);
  bool data_cell(int bank, int set, int way, int word, int bit, CellRef& out);
  int read_cell(const CellRef& c);
  std::vector<Macro> data_macros_;  // bank, tile, column
  std::vector<Macro> tag_macros_;   // bank, column
  int data_tiles_ = 0;
  int data_columns_ = 0;
  int data_rows_ = 0;
  int tag_columns_ = 0;
  int tag_rows_ = 0;
  bool tag_flops_ = false;
  std::string array_error_ = "arrays not searched";
  std::vector<StuckCell> stuck_;


  void write_done(AxiTxn& t);
  void check_assertions();
  void reset_checks();

  std::vector<std::string> args_;
  VerilatedContext* ctx_ = nullptr;
  Vsbk_llc* dut_ = nullptr;
  uint64_t serial_ = 0;
  uint64_t responses_ = 0;
  uint64_t seen_responses_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t last_prune_ = 0;
  bool hung_ = false;
  bool was_in_reset_ = false;
  bool sweep_ = false;
  uint64_t init_done_cycle_ = 0;
  uint64_t reset_release_cycle_ = 0;
  uint64_t first_ready_cycle_ = 0;
  uint64_t first_addr_ready_cycle_ = 0;
  std::function<void()> after_release_;
};

}  // namespace sbk
