#include <fcntl.h>
#include <poll.h>
#include <signal.h>
#include <spawn.h>
#include <sys/resource.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cctype>
#include <cerrno>
#include <chrono>
#include <condition_variable>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <mutex>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "bench.h"
#include "registry.h"
#include "report.h"

extern char **environ;

namespace tb {

std::vector<TestInfo> &registry() {
  static std::vector<TestInfo> tests;
  return tests;
}

}  // namespace tb

namespace {

struct Args {
  std::string test;
  std::string list;
  std::string known;
  std::string rows8_binary;
  std::string log_dir = "build/tb/logs";
  std::string numerics_dir = "build/tb/numerics";
  std::string coverage_dir;
  uint64_t seed = 0;
  bool seed_given = false;
  int jobs = 0;
  int timeout = 1800;
  bool trace = false;
  bool list_tests = false;
  std::vector<std::string> forward;   // +verilator+ options for the children
};

bool plusarg(const std::string &arg, const char *name, std::string *value) {
  const std::string prefix = std::string("+") + name + "=";
  if (arg.compare(0, prefix.size(), prefix) != 0) return false;
  *value = arg.substr(prefix.size());
  return true;
}

Args parse(int argc, char **argv) {
  Args args;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    std::string value;
    if (plusarg(arg, "test", &value)) {
      args.test = value;
    } else if (plusarg(arg, "seed", &value)) {
      args.seed = std::strtoull(value.c_str(), nullptr, 0);
      args.seed_given = true;
    } else if (plusarg(arg, "list", &value)) {
      args.list = value;
    } else if (plusarg(arg, "known", &value)) {
      args.known = value;
    } else if (plusarg(arg, "rows8", &value)) {
      args.rows8_binary = value;
    } else if (plusarg(arg, "logs", &value)) {
      args.log_dir = value;
    } else if (plusarg(arg, "numerics", &value)) {
      args.numerics_dir = value;
    } else if (plusarg(arg, "coverage", &value)) {
      args.coverage_dir = value;
    } else if (plusarg(arg, "jobs", &value)) {
      args.jobs = std::atoi(value.c_str());
    } else if (plusarg(arg, "timeout", &value)) {
      args.timeout = std::atoi(value.c_str());
    } else if (arg == "+trace") {
      args.trace = true;
    } else if (arg == "+tests") {
      args.list_tests = true;
    } else if (arg.rfind("+verilator+", 0) == 0 || arg.rfind("+return=", 0) == 0) {
      args.forward.push_back(arg);
    } else {
      fprintf(stderr, "unknown argument %s\n", arg.c_str());
      std::exit(2);
    }
  }
  return args;
}

const tb::TestInfo *find_test(const std::string &name) {
  for (const auto &test : tb::registry())
    if (test.name == name) return &test;
  return nullptr;
}

int run_one(const Args &args, int argc, char **argv) {
  const tb::TestInfo *test = find_test(args.test);
  if (!test) {
    printf("RESULT FAIL no test named %s\n", args.test.c_str());
    return 1;
  }
  const uint64_t seed = args.seed_given ? args.seed : test->seed;
  tb::bench_options.test_name = test->name;
  tb::bench_options.argc = argc;
  tb::bench_options.argv = const_cast<const char **>(argv);
  tb::bench_options.trace = args.trace;
  tb::bench_options.trace_path = "build/tb/" + test->name + ".fst";
  tb::bench_options.numerics_dir = args.numerics_dir;
  printf("test %s seed %llu ROWS %d\n", test->name.c_str(), static_cast<unsigned long long>(seed),
         tb::Bench::rows());
  fflush(stdout);

  auto &report = tb::Report::get();
  if (tb::Bench::rows() < test->min_rows) {
    printf("RESULT FAIL needs a build with ROWS %d or more\n", test->min_rows);
    return 1;
  }
  try {
    test->body(seed);
  } catch (const tb::Fatal &) {
  } catch (const std::exception &failure) {
    report.error("exception: %s", failure.what());
  }
  if (!tb::Bench::built()) {
    tb::Bench::write_empty_coverage();
    printf("coverage: no model built\n");
  }
  if (report.warnings() > 0)
    printf("WARNINGS %d, first: %s\n", report.warnings(), report.first_warning().c_str());
  if (report.errors() == 0) {
    printf("RESULT PASS\n");
    return 0;
  }
  // the list runner judges a known issue by this line: every error, and those of each check id
  std::string checks = "CHECKS errors=" + std::to_string(report.errors());
  for (const auto &[id, count] : report.id_errors()) checks += " " + id + "=" + std::to_string(count);
  printf("%s\n", checks.c_str());
  printf("RESULT FAIL %d errors, first: %s\n", report.errors(), report.first_error().c_str());
  return 1;
}

// a line of known_issues.list: the check of the test that is expected to fail, and how often
struct KnownCheck {
  std::string id;
  int count = 0;
  std::string reason;
};

struct Entry {
  std::string name;
  bool rows8 = false;
  std::string seed;
  std::vector<KnownCheck> known;
  int timeout = 0;   // seconds, 0: the runner's +timeout
};

std::vector<Entry> read_list(const std::string &path) {
  std::vector<Entry> entries;
  std::ifstream file(path);
  if (!file) {
    fprintf(stderr, "cannot read %s\n", path.c_str());
    std::exit(2);
  }
  std::string line;
  while (std::getline(file, line)) {
    const auto hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream words(line);
    Entry entry;
    if (!(words >> entry.name)) continue;
    std::string word;
    while (words >> word) {
      if (word == "rows8")
        entry.rows8 = true;
      else if (word.rfind("seed=", 0) == 0)
        entry.seed = word.substr(5);
      else if (word.rfind("timeout=", 0) == 0)
        entry.timeout = std::atoi(word.c_str() + 8);
    }
    entries.push_back(entry);
  }
  return entries;
}

bool valid_check_id(const std::string &id) {
  if (id.empty()) return false;
  for (const char c : id)
    if (!std::isalnum(static_cast<unsigned char>(c)) && c != '_' && c != '.' && c != '-') return false;
  return true;
}

// Each line: test name, check id, expected failures of that check in one run, reason. A line
// that does not parse, or that names no test, stops the runner, so that no entry is ignored.
std::map<std::string, std::vector<KnownCheck>> read_known(const std::string &path) {
  std::map<std::string, std::vector<KnownCheck>> known;
  if (path.empty()) return known;
  std::ifstream file(path);
  if (!file) {
    fprintf(stderr, "cannot read %s\n", path.c_str());
    std::exit(2);
  }
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    number++;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream words(line);
    std::string name;
    if (!(words >> name)) continue;
    KnownCheck check;
    std::string count;
    words >> check.id >> count;
    std::getline(words, check.reason);
    check.reason.erase(0, check.reason.find_first_not_of(" \t"));
    char *end = nullptr;
    const long value = std::strtol(count.c_str(), &end, 10);
    const char *problem = nullptr;
    if (!valid_check_id(check.id))
      problem = "no check id";
    else if (count.empty() || *end != '\0' || value < 1 || value > 1000000)
      problem = "no expected count (a whole number, 1 or more)";
    else if (check.reason.empty())
      problem = "no reason";
    else if (!find_test(name))
      problem = "no test of that name";
    for (const auto &other : known[name])
      if (!problem && other.id == check.id) problem = "the check is listed twice for the test";
    if (problem) {
      fprintf(stderr, "%s:%d: %s; a line is: test check_id count reason\n", path.c_str(), number, problem);
      std::exit(2);
    }
    check.count = static_cast<int>(value);
    known[name].push_back(check);
  }
  return known;
}

std::string written_data(const std::string &data, const std::string &test) {
  return data.substr(0, data.size() - 4) + "_" + test + ".dat";
}

// what a test's log shows: its result, warnings, and on a failure its error counts
struct Outcome {
  std::string result;
  std::string warnings;
  bool has_checks = false;
  int errors = 0;
  std::map<std::string, int> id_errors;
  std::vector<std::string> messages;   // the printed ERROR and FATAL lines
};

Outcome read_outcome(const std::string &log) {
  Outcome outcome;
  std::ifstream file(log);
  std::string line;
  while (std::getline(file, line)) {
    if (line.rfind("RESULT ", 0) == 0) outcome.result = line.substr(7);
    if (line.rfind("WARNINGS ", 0) == 0) outcome.warnings = line.substr(9, line.find(',') - 9);
    if (line.rfind("ERROR @", 0) == 0 || line.rfind("FATAL @", 0) == 0) outcome.messages.push_back(line);
    if (line.rfind("CHECKS ", 0) == 0) {
      outcome.has_checks = false;
      outcome.errors = 0;
      outcome.id_errors.clear();
      std::istringstream words(line.substr(7));
      std::string word;
      while (words >> word) {
        const auto equals = word.find('=');
        if (equals == std::string::npos) continue;
        const int count = std::atoi(word.c_str() + equals + 1);
        if (word.compare(0, equals, "errors") == 0) {
          outcome.errors = count;
          outcome.has_checks = true;
        } else {
          outcome.id_errors[word.substr(0, equals)] = count;
        }
      }
    }
  }
  return outcome;
}

// the listed checks as "id xcount", with their reasons when asked
std::string describe_known(const std::vector<KnownCheck> &known, bool reasons) {
  std::string text;
  for (const auto &check : known) {
    if (!text.empty()) text += reasons ? "; " : ", ";
    text += check.id + " x" + std::to_string(check.count);
    if (reasons) text += ": " + check.reason;
  }
  return text;
}

// A failed run of a listed test is a known issue only if it ended with its result, each listed
// check failed exactly its listed count or not at all, at least one of them failed, and no
// other error was counted: a different check, an assertion, a watchdog or any other fatal
// error, a crash or the wall-clock kill all make it a failure. Returns the reason it is not
// known, or an empty string; *note names the listed checks that passed.
std::string judge_known(const std::vector<KnownCheck> &known, const Outcome &outcome, bool exited_one, bool killed,
                        std::string *note) {
  if (killed) return "a wall-clock kill is not the listed failure";
  if (!exited_one || !outcome.has_checks || outcome.result.rfind("FAIL ", 0) != 0)
    return "the test did not end with a counted failure";
  int listed = 0;
  int failing = 0;
  std::string problem;
  for (const auto &check : known) {
    const auto found = outcome.id_errors.find(check.id);
    const int count = found == outcome.id_errors.end() ? 0 : found->second;
    listed += count;
    if (count == 0) {
      *note += (note->empty() ? "" : ", ") + check.id + " now passes";
      continue;
    }
    failing++;
    if (count != check.count && problem.empty())
      problem = "check " + check.id + " failed " + std::to_string(count) + " times, listed " +
                std::to_string(check.count);
  }
  if (!problem.empty()) return problem;
  if (outcome.errors != listed) {
    // the first printed error that no listed check accounts for
    std::string first;
    for (const auto &message : outcome.messages) {
      const auto colon = message.find(": ");
      const std::string text = colon == std::string::npos ? message : message.substr(colon + 2);
      bool listed_message = false;
      for (const auto &check : known)
        if (text.rfind("[" + check.id + "]", 0) == 0) listed_message = true;
      if (!listed_message) {
        first = message;
        break;
      }
    }
    return std::to_string(outcome.errors - listed) + " errors besides the listed checks" +
           (first.empty() ? "" : ", first: " + first);
  }
  if (failing == 0) return "no listed check failed";
  return "";
}

// GNU make job server client. The harness holds one slot of its own, so the first test needs
// no token, and every further test takes one byte from the server until it ends. A thread
// waits on the server while the runner has tests to start, as make itself does, so that the
// harness is not left behind the sub-makes that block on it. A pipe server is opened again
// through /proc so that the non-blocking reads change only this process's file description,
// not the one make shares with its other jobs.
class JobServer {
 public:
  JobServer() {
    const char *flags = std::getenv("MAKEFLAGS");
    if (!flags) return;
    const std::string text = flags;
    const std::string option = "--jobserver-auth=";
    const auto at = text.rfind(option);
    if (at == std::string::npos) return;
    std::string auth = text.substr(at + option.size());
    auth.resize(std::min(auth.size(), auth.find(' ')));
    if (auth.rfind("fifo:", 0) == 0) {
      fd_ = open(auth.substr(5).c_str(), O_RDWR | O_NONBLOCK | O_CLOEXEC);
      write_fd_ = fd_;
    } else {
      int read_end = -1;
      int write_end = -1;
      if (std::sscanf(auth.c_str(), "%d,%d", &read_end, &write_end) != 2) return;
      if (fcntl(read_end, F_GETFD) < 0 || fcntl(write_end, F_GETFD) < 0) return;
      fd_ = open(("/proc/self/fd/" + std::to_string(read_end)).c_str(), O_RDONLY | O_NONBLOCK | O_CLOEXEC);
      write_fd_ = write_end;
    }
    if (fd_ < 0) return;
    if (pipe2(stop_, O_CLOEXEC | O_NONBLOCK) != 0) {
      close(fd_);
      fd_ = -1;
      return;
    }
    reader_ = std::thread([this] { read_tokens(); });
  }

  ~JobServer() {
    if (!active()) return;
    {
      std::lock_guard<std::mutex> lock(mutex_);
      stopping_ = true;
    }
    wanted_changed_.notify_all();
    const char stop = 0;
    while (write(stop_[1], &stop, 1) < 0 && errno == EINTR) {
    }
    reader_.join();
    for (const char token : waiting_) give_back(token);
    for (const char token : held_) give_back(token);
    close(stop_[0]);
    close(stop_[1]);
    if (fd_ != write_fd_) close(fd_);
  }

  bool active() const { return fd_ >= 0; }

  // tokens that the runner could use now, beyond those it holds
  void want(int count) {
    {
      std::lock_guard<std::mutex> lock(mutex_);
      wanted_ = std::max(count, 0);
      while (static_cast<int>(waiting_.size()) > wanted_) {
        give_back(waiting_.back());
        waiting_.pop_back();
      }
    }
    wanted_changed_.notify_all();
  }

  // own slot first, then a token the thread has taken
  bool acquire() {
    if (!own_taken_) {
      own_taken_ = true;
      return true;
    }
    if (!active()) return true;
    std::lock_guard<std::mutex> lock(mutex_);
    if (waiting_.empty()) return false;
    held_.push_back(waiting_.back());
    waiting_.pop_back();
    return true;
  }

  void release() {
    if (!held_.empty()) {
      give_back(held_.back());
      held_.pop_back();
      return;
    }
    own_taken_ = false;
  }

  // waits up to the given time for a token to arrive
  void wait(std::chrono::milliseconds limit) {
    std::unique_lock<std::mutex> lock(mutex_);
    arrived_.wait_for(lock, limit, [this] { return !waiting_.empty(); });
  }

 private:
  void give_back(char token) {
    while (write(write_fd_, &token, 1) < 0 && errno == EINTR) {
    }
  }

  void read_tokens() {
    for (;;) {
      {
        std::unique_lock<std::mutex> lock(mutex_);
        wanted_changed_.wait(lock, [this] { return stopping_ || static_cast<int>(waiting_.size()) < wanted_; });
        if (stopping_) return;
      }
      pollfd fds[2] = {{fd_, POLLIN, 0}, {stop_[0], POLLIN, 0}};
      if (poll(fds, 2, -1) < 0) {
        if (errno == EINTR) continue;
        return;
      }
      if (fds[1].revents != 0) return;
      if ((fds[0].revents & POLLIN) == 0) {
        if (fds[0].revents != 0) return;
        continue;
      }
      char token = 0;
      if (read(fd_, &token, 1) != 1) continue;
      std::lock_guard<std::mutex> lock(mutex_);
      if (stopping_ || static_cast<int>(waiting_.size()) >= wanted_) {
        give_back(token);
        continue;
      }
      waiting_.push_back(token);
      arrived_.notify_all();
    }
  }

  int fd_ = -1;
  int write_fd_ = -1;
  int stop_[2] = {-1, -1};
  bool own_taken_ = false;
  std::vector<char> held_;
  std::mutex mutex_;
  std::condition_variable wanted_changed_;
  std::condition_variable arrived_;
  std::vector<char> waiting_;
  int wanted_ = 0;
  bool stopping_ = false;
  std::thread reader_;
};

struct Child {
  pid_t pid;
  size_t entry;
  std::chrono::steady_clock::time_point start;
  std::string log;
  std::string data;
};

int run_list(const Args &args) {
  std::vector<Entry> entries = read_list(args.list);
  const auto known = read_known(args.known);
  for (auto &entry : entries) {
    const auto found = known.find(entry.name);
    if (found != known.end()) entry.known = found->second;
  }
  mkdir("build", 0755);
  mkdir("build/tb", 0755);
  mkdir(args.log_dir.c_str(), 0755);
  if (!args.coverage_dir.empty()) mkdir(args.coverage_dir.c_str(), 0755);

  std::string self(4096, '\0');
  const ssize_t length = readlink("/proc/self/exe", self.data(), self.size() - 1);
  self.resize(length > 0 ? length : 0);

  const int jobs = args.jobs > 0 ? args.jobs : static_cast<int>(std::thread::hardware_concurrency());
  JobServer slots;
  std::vector<Child> running;
  std::vector<std::string> lines(entries.size());
  size_t next = 0;
  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  int known_passed = 0;
  int warned = 0;

  while (next < entries.size() || !running.empty()) {
    while (next < entries.size() && static_cast<int>(running.size()) < std::max(jobs, 1) &&
           slots.acquire()) {
      const Entry &entry = entries[next];
      const std::string binary = entry.rows8 ? args.rows8_binary : self;
      const std::string build = entry.rows8 ? "rows8" : "rows" + std::to_string(tb::Bench::rows());
      const std::string run = entry.seed.empty() ? entry.name : entry.name + "." + entry.seed;
      const std::string log = args.log_dir + "/" + run + "." + build + ".log";

      // A model built with coverage writes its data file when the test ends, with the
      // test's name added to the given name. The data goes beside the log unless
      // +coverage names a folder, and a stale file is removed so that it is never taken
      // for the data of this run.
      const std::string data = (args.coverage_dir.empty() ? args.log_dir : args.coverage_dir) + "/" + run +
                               "." + build + ".dat";
      unlink(data.c_str());
      unlink(written_data(data, entry.name).c_str());
      std::vector<std::string> child_args = {binary, "+test=" + entry.name, "+verilator+rand+reset+2",
                                             "+numerics=" + args.numerics_dir};
      if (!entry.seed.empty()) child_args.push_back("+seed=" + entry.seed);
      for (const auto &option : args.forward) child_args.push_back(option);
      child_args.push_back("+verilator+coverage+file+" + data);
      std::vector<char *> argv;
      for (auto &arg : child_args) argv.push_back(arg.data());
      argv.push_back(nullptr);
      posix_spawn_file_actions_t actions;
      posix_spawn_file_actions_init(&actions);
      posix_spawn_file_actions_addopen(&actions, 1, log.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
      posix_spawn_file_actions_adddup2(&actions, 1, 2);
      pid_t pid = 0;
      if (binary.empty() || posix_spawn(&pid, binary.c_str(), &actions, nullptr, argv.data(), environ) != 0) {
        lines[next] = "FAIL  " + entry.name + " [" + build + "]: cannot start " + binary;
        slots.release();
      } else {
        running.push_back(Child{pid, next, std::chrono::steady_clock::now(), log, data});
      }
      posix_spawn_file_actions_destroy(&actions);
      next++;
    }
    const int room = std::max(jobs, 1) - static_cast<int>(running.size());
    slots.want(std::min(room, static_cast<int>(entries.size() - next)));

    for (size_t i = 0; i < running.size();) {
      Child &child = running[i];
      int status = 0;
      const pid_t done = waitpid(child.pid, &status, WNOHANG);
      const double seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - child.start).count();
      const Entry &entry = entries[child.entry];
      const int limit = entry.timeout > 0 ? entry.timeout : args.timeout;
      if (done == 0 && seconds < limit) {
        i++;
        continue;
      }
      const std::string build = entry.rows8 ? "rows8" : "rows" + std::to_string(tb::Bench::rows());
      const std::string shown = entry.seed.empty() ? entry.name : entry.name + " seed " + entry.seed;
      Outcome outcome;
      std::string &result = outcome.result;
      bool pass = false;
      bool killed = false;
      if (done == 0) {
        kill(child.pid, SIGKILL);
        waitpid(child.pid, &status, 0);
        killed = true;
        result = "killed after " + std::to_string(limit) + " s";
      } else {
        outcome = read_outcome(child.log);
        pass = WIFEXITED(status) && WEXITSTATUS(status) == 0 && result == "PASS";
        const bool has_data = rename(written_data(child.data, entry.name).c_str(), child.data.c_str()) == 0;
        if (pass && !has_data && !args.coverage_dir.empty()) {
          pass = false;
          result = "no coverage data in " + child.data;
        }
        if (result.empty())
          result = WIFSIGNALED(status) ? "crashed with signal " + std::to_string(WTERMSIG(status))
                                       : "ended without a result";
      }
      const bool exited_one = !killed && WIFEXITED(status) && WEXITSTATUS(status) == 1;
      std::string note;
      const std::string not_known =
          pass || entry.known.empty() ? "" : judge_known(entry.known, outcome, exited_one, killed, &note);
      const bool is_known = !pass && !entry.known.empty() && not_known.empty();
      if (result.rfind("FAIL ", 0) == 0) result = result.substr(5);
      char timing[32];
      snprintf(timing, sizeof timing, "%.1f s", seconds);
      std::string line;
      if (pass) {
        line = "PASS  " + shown + " [" + build + "] " + timing;
        if (!entry.known.empty())
          line += " (listed as a known issue, now passes: " + describe_known(entry.known, false) + ")";
      } else if (is_known) {
        line = "KNOWN " + shown + " [" + build + "] " + timing + ": " + result + " (known issue " +
               describe_known(entry.known, true) + (note.empty() ? "" : "; " + note) + ")";
      } else {
        line = "FAIL  " + shown + " [" + build + "] " + timing + ": " + result;
        if (!entry.known.empty())
          line += " (listed as a known issue of " + describe_known(entry.known, false) + ", but " + not_known + ")";
        line += " (log " + child.log + ")";
      }
      if (!outcome.warnings.empty()) {
        line += " (" + outcome.warnings + " warnings)";
        warned++;
      }
      printf("%s\n", line.c_str());
      fflush(stdout);
      if (pass) {
        passed++;
        if (!entry.known.empty()) known_passed++;
      } else if (is_known) {
        known_failed++;
      } else {
        failed++;
      }
      running.erase(running.begin() + i);
      slots.release();
    }
    if (!running.empty()) slots.wait(std::chrono::milliseconds(20));
  }
  for (size_t i = 0; i < entries.size(); i++)
    if (!lines[i].empty()) {
      printf("%s\n", lines[i].c_str());
      failed++;
    }

  printf("%d passed, %d failed\n", passed, failed);
  rusage usage{};
  getrusage(RUSAGE_CHILDREN, &usage);
  printf("test processes used %.0f s of CPU\n", static_cast<double>(usage.ru_utime.tv_sec + usage.ru_stime.tv_sec) +
                                                      1e-6 * static_cast<double>(usage.ru_utime.tv_usec + usage.ru_stime.tv_usec));
  if (known_failed > 0) printf("%d known issues failed as listed\n", known_failed);
  if (known_passed > 0)
    printf("%d tests listed as known issues now pass; remove their entries from the known-issues list so that "
           "a later failure fails the run\n",
           known_passed);
  if (warned > 0) printf("%d tests printed warnings\n", warned);
  return failed == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  setvbuf(stdout, nullptr, _IOLBF, 0);
  const Args args = parse(argc, argv);
  if (args.list_tests) {
    for (const auto &test : tb::registry()) printf("%s %d\n", test.name.c_str(), test.min_rows);
    return 0;
  }
  if (!args.test.empty()) return run_one(args, argc, argv);
  if (!args.list.empty()) return run_list(args);
  fprintf(stderr,
          "usage: %s +test=NAME [+seed=N] [+trace] | +list=FILE [+known=FILE] [+rows8=BINARY] [+jobs=N]"
          " [+coverage=DIR]\n",
          argv[0]);
  return 2;
}
