#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>
#include <vector>

#include "axi_mem.h"
#include "job.h"
#include "memory.h"

namespace tb {

// what a test knows about a job beyond the model
struct Expect {
  std::vector<uint8_t> status;   // allowed statuses, empty: the model decides
  int committed = -1;            // append-committed bit, -1: the model decides
  int64_t saturations = -1;
  bool compare = true;           // compare outputs when the job ends OK
  bool reads_kv = true;          // false: the job must not read KV data
  bool unread = false;           // its descriptor read fails, so it has no sequence and no tag
};

struct Job {
  uint16_t index = 0;
  uint64_t serial = 0;             // submission order
  Descriptor desc;
  Config cfg{};
  Expect expect;
  uint8_t desc_bytes[64] = {};
  bool valid = false;
  bza_model::JobResult model{};
  bool model_ran = false;
  std::vector<uint32_t> entries;   // block-table entries at submission

  struct Segment {
    uint64_t page;
    int first;
    int count;
  };
  std::vector<Segment> segments;   // KV lines the job reads from memory
  std::vector<uint64_t> append_keys;   // its lines in the append-write table
  std::vector<std::pair<uint64_t, uint64_t>> append_ranges;   // lines and scale pairs that its append writes
  // bytes of the reference memory before the model's append writes, to undo an append that failed
  std::vector<bza_model::Write> append_undo;

  // port cycles of an append job, for the log of a job whose append fails with it
  // The table is shared by the jobs of a sequence, so a table read is only the job's own when no
  // older job of the sequence was still pending.
  struct AppendTimes {
    uint64_t descriptor = 0;       // its descriptor read; reads before it are not counted
    uint64_t older_record = 0;     // last record of an older job of the sequence
    uint64_t query_issue = 0;
    uint64_t error = 0;            // first error beat of its Q, table or source reads
    uint64_t error_addr = 0;
    uint64_t table_issue = 0;      // table lines of the appended positions
    uint64_t table_beat = 0;
    uint64_t source_issue = 0;
    uint64_t source_beat = 0;      // last source beat so far
    uint64_t write = 0;            // first append write beat
  };
  AppendTimes times;

  // Marks by a failed append. A job is marked by the latest cycle in which the mark may take
  // effect, and issues no read after that cycle.
  uint64_t marked = 0;               // 0: not marked
  uint16_t marked_by = 0;
  uint64_t append_failed = 0;        // mark cycle of its own failed append, 0: not known to fail
  std::map<uint64_t, uint64_t> answered;   // cycle of the OKAY response of each appended line and pair

  std::set<uint64_t> combine_bursts;   // output and log-sum-exp bursts of a split job, by address

  bool done = false;
  bool discarded = false;
  bool record_issued = false;
  bool record_lost = false;
  Record record;
  uint64_t submit_cycle = 0;
  uint64_t record_cycle = 0;
  int writes_outstanding = 0;
  int write_errors = 0;
};

class Scoreboard : public AxiObserver {
 public:
  Scoreboard(Memory &memory, Memory &reference, AxiMemory &axi, const uint64_t &cycle);

  // ring geometry as programmed
  void set_rings(uint64_t desc_base, int desc_log2, uint64_t cpl_base, int cpl_log2);
  void ring_reset();
  // block reset: jobs in flight are dropped without records
  void reset();

  Job &register_job(uint16_t index, const Descriptor &desc, const Config &cfg, const Expect &expect);
  void doorbell(uint16_t prod);
  void completion_consumed(uint16_t cons) { cpl_cons_ = cons; }
  void set_pool(const Config &cfg) { pool_ = cfg; }

  // end of test: every job has its record, every KV line read as often as needed
  void finish();

  // SEQ_CLEAR: jobs validated afterwards are not marked by the sequence's earlier failure
  void seq_clear(uint8_t seq);

  bool all_done() const { return active_.empty(); }
  size_t pending() const { return active_.size(); }
  const Job *find(uint16_t index) const;
  // a further status that a race of the test makes legal for a pending job, beside the model's
  void allow_status(uint16_t index, uint8_t status);
  const std::vector<const Job *> &finished() const { return order_; }
  bza_model::SequenceState &sequences() { return sequences_; }

  std::function<void(uint64_t slot_addr)> on_lost_record;
  std::function<void(const Job &)> on_job_done;

  // counters for tests
  uint64_t first_doorbell_cycle = 0;
  uint64_t last_record_cycle = 0;
  uint64_t kv_lines_requested = 0;
  uint64_t kv_beats = 0;
  uint64_t records = 0;
  uint64_t lost_records = 0;
  uint16_t cpl_prod() const { return cpl_prod_; }
  uint64_t unchecked_outputs = 0;   // OK jobs not compared byte-exactly

  struct ReadLog {
    uint64_t cycle;
    int port;
    uint8_t id;
    uint64_t addr;
    uint64_t end;
  };
  std::vector<ReadLog> reads;           // every accepted read burst
  struct ErrorBeat {
    uint64_t cycle;
    uint64_t burst_addr;
    uint64_t burst_end;
    uint64_t beat_addr;
  };
  std::vector<ErrorBeat> read_errors;   // beats answered with an error
  bool keep_read_log = true;
  struct WriteLog {
    uint64_t cycle;
    uint64_t addr;
    uint64_t strobe;
  };
  std::vector<WriteLog> writes;         // write beats, when keep_write_log is set
  bool keep_write_log = false;
  // reads of these ranges skip the append-order check, for pages that a test shares on purpose
  std::vector<std::pair<uint64_t, uint64_t>> shared_reads;

  void on_read_address(const ReadBurst &burst) override;
  void on_read_beat(const ReadBurst &burst, int beat, uint8_t resp) override;
  void on_write_address(WriteBurst &burst) override;
  void on_write_beat(WriteBurst &burst, int beat, uint64_t addr, const uint8_t *data,
                     uint64_t strobe) override;
  void on_write_response(const WriteBurst &burst) override;

 private:
  enum class Kind { Output, Scratch, Append, Completion };

  struct Region {
    uint64_t end;
    Job *job;
    Kind kind;
  };

  struct BurstInfo {
    Kind kind = Kind::Output;
    Job *job = nullptr;
    bool known = false;
    std::vector<Job *> busy_jobs;                         // records: jobs with writes in flight
    bool has_record = false;
    uint8_t record_bytes[16] = {};
    uint64_t slot_addr = 0;
  };

  struct PageLines {
    std::array<int16_t, 32> expected{};
    std::array<int16_t, 32> observed{};
  };

  // Every 64-byte half of an appended K or V token and every opened scale pair,
  // with the appends that write it in submission order. A rewritten draft token
  // has several writers.
  enum class WriteState { Due, Issued, Done };
  struct AppendWriter {
    Job *job;
    WriteState state;
    uint64_t answered = 0;   // cycle of its write response
  };
  // a range of an ended append, kept while a read that rose before its release may still arrive
  struct ReleasedRange {
    uint64_t lo;
    uint64_t hi;
    const Job *job;
    uint64_t released;
  };
  struct AppendLine {
    uint64_t end;
    std::vector<AppendWriter> writers;
  };

  void add_region(uint64_t lo, uint64_t hi, Job *job, Kind kind);
  const Region *region_at(uint64_t addr, uint64_t *start) const;
  void complete(Job &job, const Record &record, bool lost);
  bool append_failed_with_job(const Job &job) const;
  void check_status(Job &job);
  void check_append_writes(const Job &job);
  void follow_failed_append(Job &job);
  void track_append_reads(const ReadBurst &burst, int beat, uint8_t resp);
  void compare_writes(Job &job);
  void run_model(Job &job);
  void add_append_line(uint64_t lo, uint64_t hi, Job &job);
  void drop_append_writer(Job &job);
  Job *claim_append_write(uint64_t lo, uint64_t hi, uint64_t burst_serial);
  bool rewritten_later(const Job &job, uint64_t addr) const;
  void append_failure(Job &job, uint64_t failed, uint64_t mark, const char *cause, uint64_t addr);
  bool needs(const Job &job, uint64_t lo, uint64_t hi) const;
  void check_failed_ranges(const ReadBurst &burst);
  void check_pending_appends(const ReadBurst &burst);
  void check_combine_burst(Job &job, const WriteBurst &burst);
  void check_combine_complete(const Job &job);
  void check_marked_read(const ReadBurst &burst);
  void retire_marks();

  Memory &mem_;
  Memory &ref_;
  AxiMemory &axi_;
  const uint64_t &cycle_;
  Config pool_{};

  uint64_t desc_base_ = 0;
  uint32_t desc_entries_ = 2;
  uint64_t cpl_base_ = 0;
  int cpl_log2_ = 1;
  uint16_t desc_announced_ = 0;
  uint16_t desc_fetched_ = 0;
  std::set<uint16_t> desc_read_ahead_;
  uint16_t cpl_prod_ = 0;
  uint16_t cpl_cons_ = 0;
  uint16_t record_writes_ = 0;

  std::map<uint16_t, std::unique_ptr<Job>> active_;
  std::vector<Job *> append_jobs_;   // pending jobs with append set
  std::vector<std::unique_ptr<Job>> retired_;
  std::vector<const Job *> order_;
  std::map<uint64_t, Region> regions_;
  std::unordered_map<uint64_t, BurstInfo> bursts_;
  std::unordered_map<uint64_t, PageLines> lines_;
  std::map<uint64_t, AppendLine> append_lines_;
  std::vector<ReleasedRange> released_;
  std::unordered_map<uint64_t, std::vector<std::pair<uint64_t, Job *>>> burst_appends_;
  uint64_t next_serial_ = 0;
  bza_model::SequenceState sequences_{};
  std::vector<Job *> failed_appends_;     // their ranges may not be read until the marked jobs end
  std::vector<Job *> marked_;             // pending jobs with a mark
  std::array<uint64_t, 256> seq_mark_{};  // mark of a sequence's failure, for jobs validated later
  std::array<uint16_t, 256> seq_mark_by_{};
};

}  // namespace tb
