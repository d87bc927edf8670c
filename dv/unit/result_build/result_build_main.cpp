#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_result_build.h"
#include "verilated.h"

namespace {

constexpr uint8_t kRecordInterval = 0;
constexpr uint8_t kRecordBlockEnd = 2;
constexpr uint64_t kEndOfTime = ~0ull;
constexpr int kLaneBlocks = 4;
constexpr uint64_t kNoProgressCycles = 2000;
constexpr uint64_t kFailurePrintLimit = 20;

// a piece's class: match alone is hold, recovery alone is recovery, neither is none
enum Class { kNone = 0, kHold = 1, kRecovery = 2 };

struct Piece {
  uint64_t start = 0;
  uint64_t step = 1;
  uint32_t count = 1;
  Class cls = kNone;
  uint64_t stop() const { return start + step * count; }
};

struct Word {
  bool block_end = false;
  int pieces = 0;
  Piece piece[2];
};

struct Record {
  uint8_t kind = kRecordInterval;
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t count = 0;
  bool at_first = false;
  bool at_last = false;
  bool recovery = false;
};

struct Block {
  bool next_valid = false;
  bool next_trusted = false;
  uint64_t next_base = 0;
  std::vector<Piece> pieces;
  std::vector<Word> words;
};

struct Job {
  bool phase_b = true;
  bool pattern = false;
  uint64_t limit = 0;
  std::vector<Block> blocks;
};

// Intervals of a block from its pieces, and the as-of end of the one still open at the block end.
// Pieces of one class in a row join, and a piece of any other class ends the interval.
std::vector<Record> expected_records(const Job& job, const Block& block) {
  std::vector<Record> records;
  bool open = false;
  bool seen = false;
  Class open_class = kNone;
  Record current;
  for (const Piece& piece : block.pieces) {
    if (open && piece.cls != open_class) {
      records.push_back(current);
      open = false;
    }
    if (piece.cls != kNone) {
      if (!open) {
        open = true;
        open_class = piece.cls;
        current = Record{};
        current.start = piece.start;
        current.at_first = !seen;
        current.recovery = piece.cls == kRecovery;
      }
      current.count += piece.count;
      current.end = piece.stop();
    }
    seen = true;
  }
  if (open) {
    current.at_last = true;
    if (job.phase_b && block.next_trusted) {
      const uint64_t limit_end =
          current.end > kEndOfTime - job.limit ? kEndOfTime : current.end + job.limit;
      const uint64_t next = block.next_valid ? block.next_base : kEndOfTime;
      current.end = std::min(limit_end, next);
    }
    records.push_back(current);
  }
  Record end;
  end.kind = kRecordBlockEnd;
  records.push_back(end);
  return records;
}

struct Traffic {
  int take_percent = 50;
  int offer_percent = 70;
  int ready_percent = 70;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(std::make_unique<Vtb_result_build>(context)), rng_(seed) {}
  ~Bench() { top_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }
  uint64_t widened() const { return widened_; }
  uint64_t capped() const { return capped_; }
  uint64_t saturated() const { return saturated_; }
  uint64_t records() const { return records_; }
  uint64_t recovery_records() const { return recovery_records_; }
  uint64_t double_closes() const { return double_closes_; }
  uint64_t stalled_double_closes() const { return stalled_double_closes_; }
  void set_traffic(const Traffic& traffic) { traffic_ = traffic; }

  void check(bool condition, const char* what, uint64_t detail = 0) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= kFailurePrintLimit) {
        std::printf("FAIL cycle %llu job %llu: %s (0x%llx)\n",
                    static_cast<unsigned long long>(cycle_),
                    static_cast<unsigned long long>(job_number_), what,
                    static_cast<unsigned long long>(detail));
      }
    }
  }

  void reset() {
    quiet();
    top_->rst_ni = 0;
    for (int i = 0; i < 4; ++i) {
      clock();
    }
    top_->rst_ni = 1;
    clock();
  }

  // a job to its end, or to an abort after that many words
  void run(const Job& job, int abort_after = -1) {
    ++job_number_;
    start(job);
    std::deque<Record> expected;
    size_t taken = 0;
    size_t block = 0;
    size_t word = 0;
    int outstanding = 0;
    int words_in = 0;
    bool offer_held = false;
    bool double_taken = false;
    uint64_t last_progress = cycle_;
    for (const Block& each : job.blocks) {
      for (const Record& record : expected_records(job, each)) {
        expected.push_back(record);
        count_widening(job, each, record);
      }
    }
    std::vector<std::vector<bool>> doubles;
    for (const Block& each : job.blocks) {
      doubles.push_back(double_close_words(each));
    }
    while (block < job.blocks.size() || !expected.empty()) {
      if (abort_after >= 0 && words_in >= abort_after) {
        abort_job(job);
        return;
      }
      // the lane takes a block long before its first word reaches the builder
      const bool take = taken < job.blocks.size() && outstanding < kLaneBlocks &&
                        percent() < traffic_.take_percent;
      top_->block_take_i = take;
      if (take) {
        const Block& next = job.blocks[taken];
        top_->next_valid_i = next.next_valid;
        top_->next_trusted_i = next.next_trusted;
        top_->next_base_i = next.next_base;
      } else {
        top_->next_valid_i = rng_() & 1;
        top_->next_trusted_i = rng_() & 1;
        top_->next_base_i = rng_();
      }
      const bool offer = block < taken && (offer_held || percent() < traffic_.offer_percent);
      top_->in_valid_i = offer;
      if (offer) {
        drive_word(job.blocks[block].words[word]);
      }
      top_->rec_ready_i = percent() < traffic_.ready_percent;

      top_->clk_i = 0;
      top_->eval();
      // a word that closes two intervals holds the builder's input for the cycle after it is taken
      if (double_taken) {
        check(!top_->in_ready_o, "input ready behind a word closing two intervals", word);
        if (!top_->rec_ready_i) {
          ++stalled_double_closes_;
        }
      }
      double_taken = offer && top_->in_ready_o && doubles[block][word];
      if (double_taken) {
        ++double_closes_;
      }
      if (offer && top_->in_ready_o) {
        offer_held = false;
        ++words_in;
        last_progress = cycle_;
        if (++word == job.blocks[block].words.size()) {
          word = 0;
          ++block;
        }
      } else {
        offer_held = offer;
      }
      if (top_->rec_valid_o && top_->rec_ready_i) {
        last_progress = cycle_;
        check(!expected.empty(), "record not expected", top_->rec_end_o);
        if (!expected.empty()) {
          compare(expected.front());
          if (expected.front().kind == kRecordBlockEnd) {
            --outstanding;
          }
          expected.pop_front();
        }
      }
      if (take) {
        ++taken;
        ++outstanding;
      }
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
      if (cycle_ - last_progress > kNoProgressCycles) {
        check(false, "no progress", expected.size());
        return;
      }
    }
    quiet();
    for (int i = 0; i < 10; ++i) {
      top_->rec_ready_i = 1;
      clock();
      check(!top_->rec_valid_o, "record after the last block");
    }
  }

 private:
  int percent() { return static_cast<int>(rng_() % 100); }

  void quiet() {
    top_->job_start_i = 0;
    top_->abort_i = 0;
    top_->block_take_i = 0;
    top_->in_valid_i = 0;
    top_->rec_ready_i = 0;
  }

  void clock() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  void start(const Job& job) {
    quiet();
    top_->join_phase_b_i = job.phase_b;
    top_->pattern_job_i = job.pattern;
    top_->asof_limit_i = job.limit;
    top_->job_start_i = 1;
    clock();
    top_->job_start_i = 0;
    clock();
    check(!top_->rec_valid_o, "record after job start");
  }

  // words offered under abort are taken and dropped, and the next job starts clean
  void abort_job(const Job& job) {
    top_->abort_i = 1;
    top_->block_take_i = 0;
    for (int i = 0; i < 6; ++i) {
      top_->in_valid_i = 1;
      drive_word(job.blocks.front().words.front());
      top_->clk_i = 0;
      top_->eval();
      if (i > 0) {
        check(top_->in_ready_o, "word refused under abort");
      }
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
      if (i > 0) {
        check(!top_->rec_valid_o, "record under abort");
      }
    }
    quiet();
  }

  void drive_word(const Word& word) {
    top_->block_end_i = word.block_end;
    top_->piece_valid_i = word.pieces == 0 ? 0 : (word.pieces == 1 ? 1 : 3);
    top_->piece_match_i =
        (word.piece[0].cls == kHold ? 1 : 0) | (word.pieces == 2 && word.piece[1].cls == kHold ? 2 : 0);
    top_->piece_recovery_i = (word.piece[0].cls == kRecovery ? 1 : 0) |
                             (word.pieces == 2 && word.piece[1].cls == kRecovery ? 2 : 0);
    top_->start0_i = word.piece[0].start;
    top_->step0_i = word.piece[0].step;
    top_->count0_i = word.piece[0].count;
    top_->start1_i = word.piece[1].start;
    top_->step1_i = word.piece[1].step;
    top_->count1_i = word.piece[1].count;
  }

  void compare(const Record& want) {
    ++records_;
    check(top_->rec_kind_o == want.kind, "record kind", top_->rec_kind_o);
    if (want.kind != kRecordInterval) {
      return;
    }
    check(top_->rec_start_o == want.start, "interval start", top_->rec_start_o);
    check(top_->rec_end_o == want.end, "interval end", top_->rec_end_o);
    check(top_->rec_count_o == want.count, "interval count", top_->rec_count_o);
    check(top_->rec_at_first_o == want.at_first, "interval at_first", top_->rec_at_first_o);
    check(top_->rec_at_last_o == want.at_last, "interval at_last", top_->rec_at_last_o);
    check(top_->rec_recovery_o == want.recovery, "interval class", top_->rec_recovery_o);
    if (want.recovery) {
      ++recovery_records_;
    }
  }

  // words whose second piece closes the interval that their first piece closed one behind
  static std::vector<bool> double_close_words(const Block& block) {
    std::vector<bool> doubles;
    Class open = kNone;
    for (const Word& word : block.words) {
      int closes = 0;
      for (int p = 0; p < word.pieces; ++p) {
        if (open != kNone && word.piece[p].cls != open) {
          ++closes;
        }
        open = word.piece[p].cls;
      }
      doubles.push_back(closes == 2);
    }
    return doubles;
  }

  void count_widening(const Job& job, const Block& block, const Record& record) {
    if (!job.phase_b || !record.at_last || !block.next_trusted) {
      return;
    }
    const Piece& last = block.pieces.back();
    ++widened_;
    if (block.next_valid && record.end == block.next_base) {
      ++capped_;
    }
    if (record.end == kEndOfTime && last.stop() != kEndOfTime) {
      ++saturated_;
    }
  }

  std::unique_ptr<Vtb_result_build> top_;
  std::mt19937_64 rng_;
  Traffic traffic_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t job_number_ = 0;
  uint64_t widened_ = 0;
  uint64_t capped_ = 0;
  uint64_t saturated_ = 0;
  uint64_t records_ = 0;
  uint64_t recovery_records_ = 0;
  uint64_t double_closes_ = 0;
  uint64_t stalled_double_closes_ = 0;
};

// words of one or two pieces, then the block end word
void pack_words(std::mt19937_64& rng, Block& block) {
  block.words.clear();
  for (size_t i = 0; i < block.pieces.size();) {
    Word word;
    word.pieces = (i + 1 < block.pieces.size() && rng() % 2 == 0) ? 2 : 1;
    for (int p = 0; p < word.pieces; ++p) {
      word.piece[p] = block.pieces[i + p];
    }
    i += word.pieces;
    block.words.push_back(word);
  }
  Word end;
  end.block_end = true;
  block.words.push_back(end);
}

Block make_block(std::vector<Piece> pieces, bool next_valid, bool next_trusted,
                 uint64_t next_base) {
  Block block;
  block.pieces = std::move(pieces);
  block.next_valid = next_valid;
  block.next_trusted = next_trusted;
  block.next_base = next_base;
  return block;
}

Piece piece(uint64_t start, uint64_t step, uint32_t count, bool match) {
  return Piece{start, step, count, match ? kHold : kNone};
}

Piece classed(uint64_t start, uint64_t step, uint32_t count, Class cls) {
  return Piece{start, step, count, cls};
}

// every piece a word of its own, or pieces paired from the first
void pack_fixed(Block& block, int pieces_per_word) {
  block.words.clear();
  for (size_t i = 0; i < block.pieces.size();) {
    Word word;
    word.pieces = (pieces_per_word == 2 && i + 1 < block.pieces.size()) ? 2 : 1;
    for (int p = 0; p < word.pieces; ++p) {
      word.piece[p] = block.pieces[i + p];
    }
    i += word.pieces;
    block.words.push_back(word);
  }
  Word end;
  end.block_end = true;
  block.words.push_back(end);
}

// pattern cases: literal pairs of both orders behind an open interval of the other class, and a
// class change at every piece, each packed in pairs and as single pieces, with the record
// consumer fast and slow
void pattern_cases(Bench& bench) {
  auto run_one = [&](std::vector<Piece> pieces, int pieces_per_word, int ready_percent) {
    Block block = make_block(std::move(pieces), false, false, 0);
    pack_fixed(block, pieces_per_word);
    Job job;
    job.phase_b = false;
    job.pattern = true;
    job.blocks.push_back(block);
    Traffic traffic;
    traffic.take_percent = 100;
    traffic.offer_percent = 100;
    traffic.ready_percent = ready_percent;
    bench.set_traffic(traffic);
    bench.run(job);
  };
  const int readies[] = {100, 50, 10};
  for (int ready : readies) {
    // hold [1000, 1300), then a pair of recovery at 1300 and hold at 1310
    run_one({classed(1000, 10, 30, kHold), classed(1300, 10, 1, kRecovery),
             classed(1310, 10, 1, kHold), classed(1320, 10, 1, kNone)},
            1, ready);
    std::vector<Piece> pairs = {classed(1000, 10, 30, kHold), classed(1300, 10, 1, kRecovery),
                                classed(1310, 10, 1, kHold), classed(1320, 10, 1, kNone)};
    Block block = make_block(pairs, false, false, 0);
    block.words.clear();
    Word head;
    head.pieces = 1;
    head.piece[0] = pairs[0];
    Word pair;
    pair.pieces = 2;
    pair.piece[0] = pairs[1];
    pair.piece[1] = pairs[2];
    Word tail;
    tail.pieces = 1;
    tail.piece[0] = pairs[3];
    Word end;
    end.block_end = true;
    block.words = {head, pair, tail, end};
    Job job;
    job.phase_b = false;
    job.pattern = true;
    job.blocks.push_back(block);
    Traffic traffic;
    traffic.take_percent = 100;
    traffic.offer_percent = 100;
    traffic.ready_percent = ready;
    bench.set_traffic(traffic);
    bench.run(job);

    // the other order: recovery open, a pair of hold then recovery
    Block other = make_block({classed(500, 1, 5, kRecovery), classed(505, 1, 1, kHold),
                              classed(506, 1, 1, kRecovery), classed(507, 1, 3, kRecovery)},
                             false, false, 0);
    other.words.clear();
    Word first;
    first.pieces = 1;
    first.piece[0] = other.pieces[0];
    Word second;
    second.pieces = 2;
    second.piece[0] = other.pieces[1];
    second.piece[1] = other.pieces[2];
    Word third;
    third.pieces = 1;
    third.piece[0] = other.pieces[3];
    other.words = {first, second, third, end};
    job.blocks = {other};
    bench.run(job);

    // a class change at every piece, over all nine ordered pairs of classes
    std::vector<Piece> changes;
    uint64_t time = 7;
    const Class order[] = {kHold, kRecovery, kHold, kNone, kRecovery, kNone, kHold, kHold,
                           kRecovery, kRecovery, kNone, kNone, kHold, kRecovery};
    for (const Class cls : order) {
      changes.push_back(classed(time, 3, 1, cls));
      time += 3;
    }
    run_one(changes, 2, ready);
    run_one(changes, 1, ready);
    changes.erase(changes.begin());
    run_one(changes, 2, ready);
  }
}

void directed_cases(Bench& bench) {
  std::mt19937_64 rng(7);
  auto run_one = [&](bool phase_b, uint64_t limit, Block block) {
    pack_words(rng, block);
    Job job;
    job.phase_b = phase_b;
    job.limit = limit;
    job.blocks.push_back(block);
    bench.run(job);
  };

  // the last sample at 995 with step 10 matches and the trusted next block starts at 1000
  run_one(true, kEndOfTime, make_block({piece(905, 10, 10, true)}, true, true, 1000));
  // untrusted, the interval keeps its own end
  run_one(true, kEndOfTime, make_block({piece(905, 10, 10, true)}, true, false, 1000));
  // the limit ends it before the next base
  run_one(true, 2, make_block({piece(905, 10, 10, true)}, true, true, 1010));
  // the directory's last block holds to the end of time, or to the limit
  run_one(true, kEndOfTime, make_block({piece(905, 10, 10, true)}, false, true, 0));
  run_one(true, 50, make_block({piece(905, 10, 10, true)}, false, true, 0));
  // end plus limit saturates
  run_one(true, 1ull << 63,
          make_block({piece(0xc000'0000'0000'0000ull, 10, 3, true)}, false, true, 0));
  // a next base before the interval's own end still ends it
  run_one(true, 100, make_block({piece(905, 10, 10, true)}, true, true, 950));
  // only the interval open at the block end is widened
  run_one(true, 100,
          make_block({piece(100, 10, 2, true), piece(120, 10, 1, false), piece(130, 10, 2, true),
                      piece(150, 10, 1, false)},
                     true, true, 1000));
  // a plain job never widens
  run_one(false, 100, make_block({piece(905, 10, 10, true)}, true, true, 1000));
}

Job random_job(Bench& bench) {
  auto& rng = bench.rng();
  Job job;
  job.pattern = rng() % 3 == 0;
  job.phase_b = !job.pattern && rng() % 5 != 0;
  switch (rng() % 5) {
    case 0: job.limit = 0; break;
    case 1: job.limit = rng() % 100; break;
    case 2: job.limit = kEndOfTime; break;
    case 3: job.limit = rng(); break;
    default: job.limit = rng() % 100000; break;
  }
  const int blocks = 1 + static_cast<int>(rng() % 30);
  const bool high = rng() % 4 == 0;
  uint64_t time = high ? kEndOfTime - (1ull << 40) - rng() % (1ull << 40) : rng() % 100000;
  for (int b = 0; b < blocks; ++b) {
    Block block;
    const int pieces = static_cast<int>(rng() % 9);
    // a block holds at most 65,535 samples
    uint32_t samples_left = 65535;
    for (int p = 0; p < pieces && samples_left > 0; ++p) {
      Piece each;
      each.step = 1 + rng() % 1000;
      each.count = 1 + static_cast<uint32_t>(rng() % (rng() % 8 == 0 ? 65535 : 20));
      each.count = std::min(each.count, samples_left);
      each.start = time + (rng() % 3 == 0 ? rng() % 50 : 0);
      each.cls = rng() % 2 == 0 ? kHold : kNone;
      if (job.pattern && rng() % 2 == 0) {
        each.cls = each.cls == kHold ? kRecovery : kHold;
      }
      if (each.start > kEndOfTime - 1 - each.step * each.count) {
        each.count = 1;
        each.step = 1;
        each.start = std::min(each.start, kEndOfTime - 2);
      }
      time = each.stop();
      samples_left -= each.count;
      block.pieces.push_back(each);
    }
    block.next_valid = rng() % 5 != 0;
    block.next_trusted = rng() % 10 < 7;
    switch (rng() % 5) {
      case 0: block.next_base = time; break;
      case 1: block.next_base = time - std::min<uint64_t>(time, rng() % 200); break;
      case 2: block.next_base = time + rng() % 200; break;
      case 3: block.next_base = rng(); break;
      default: block.next_base = time + rng() % 100000; break;
    }
    if (block.next_valid && block.next_trusted && rng() % 2 == 0) {
      time = std::max(time, block.next_base);
    }
    pack_words(rng, block);
    job.blocks.push_back(block);
  }
  return job;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 200;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("jobs=")) {
    if (std::strlen(arg) > 6) jobs = std::atoi(arg + 6);
  }

  Bench bench(context.get(), seed);
  bench.reset();
  directed_cases(bench);
  pattern_cases(bench);
  for (int number = 0; number < jobs; ++number) {
    Traffic traffic;
    traffic.take_percent = 10 + static_cast<int>(bench.rng()() % 91);
    traffic.offer_percent = 10 + static_cast<int>(bench.rng()() % 91);
    traffic.ready_percent = 10 + static_cast<int>(bench.rng()() % 91);
    bench.set_traffic(traffic);
    const Job job = random_job(bench);
    if (bench.rng()() % 8 == 0) {
      int words = 0;
      for (const Block& block : job.blocks) {
        words += static_cast<int>(block.words.size());
      }
      bench.run(job, static_cast<int>(bench.rng()() % static_cast<uint64_t>(words)));
    } else {
      bench.run(job);
    }
  }

  std::printf("as-of: %llu records, %llu widened, %llu ended at the next base, %llu saturated\n",
              static_cast<unsigned long long>(bench.records()),
              static_cast<unsigned long long>(bench.widened()),
              static_cast<unsigned long long>(bench.capped()),
              static_cast<unsigned long long>(bench.saturated()));
  std::printf("classes: %llu recovery records, %llu words closing two intervals, %llu of them "
              "stalled by the consumer\n",
              static_cast<unsigned long long>(bench.recovery_records()),
              static_cast<unsigned long long>(bench.double_closes()),
              static_cast<unsigned long long>(bench.stalled_double_closes()));
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  std::printf("result_build: %llu checks, %llu failed\n",
              static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
