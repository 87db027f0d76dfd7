#include <fcntl.h>
#include <signal.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <map>
#include <sstream>

#include "hsb_tb.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr uint64_t kSnoopAnswerLimit = 12;
const std::string kAnswerOnlyTag = "snoop-answer:";
const std::string kChangeTimeTag = "change-time:";

#ifdef HSB_SMALL_BUILD
const std::string kBuildName = "small";
#else
const std::string kBuildName = "large";
#endif

struct Running {
  pid_t pid;
  int pipe_fd;
  std::string name;
  uint64_t seed;
  std::chrono::steady_clock::time_point start;
  std::string output;
};

std::string first_design_error(const std::string& log_path) {
  std::ifstream in(log_path);
  std::string line;
  while (std::getline(in, line))
    if (line.find("%Error") != std::string::npos || line.find("Assertion") != std::string::npos) return line;
  return "";
}

// runs in the child, result line goes back through the pipe
int run_child(const TestCase& test, const std::string& log_path, int fd) {
  int log = open(log_path.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
  if (log >= 0) {
    dup2(log, 1);
    dup2(log, 2);
    close(log);
  }
  TestConfig config = test.make();
  Harness harness(config);
  bool pass = harness.run();
#if VM_COVERAGE
  std::string coverage_path = log_path.substr(0, log_path.size() - 4) + ".dat";
  harness.context->coveragep()->write(coverage_path.c_str());
#endif
  std::string text;
  for (const std::string& note : harness.notes) std::cout << note << "\n";
  for (auto& entry : harness.cover) std::cout << "cover " << entry.first << ": " << entry.second << "\n";
  for (Core& core : harness.cores) {
    std::cout << "core " << core.id << " loads " << core.counters.loads << " stores " << core.counters.stores
              << " fences " << core.counters.fences << " amos " << core.counters.amos << " flushes "
              << core.counters.flushes << " (with commit " << core.counters.flush_with_commit << ") squashes "
              << core.counters.squashes << " replays";
    for (int r = 1; r < 8; ++r) std::cout << " " << core.counters.replay[r];
    std::cout << "\n";
  }
  std::cout.flush();
  if (pass) {
    text = "PASS " + (harness.figure.empty() ? "" : harness.figure + "; ") + harness.notes.back();
  } else {
    std::string reason = harness.reason;
    if (!harness.figure.empty() && reason.find(harness.figure) == std::string::npos) reason += "; " + harness.figure;
    if (reason.find("design assertion") != std::string::npos) {
      std::string line = first_design_error(log_path);
      if (!line.empty()) reason += " (" + line + ")";
    }
    std::cout << "FAIL " << reason << "\n";
    std::cout.flush();
    text = "FAIL " + reason;
  }
  const SnoopAnswerFigure& answers = snoop_answer_figure;
  text += "; snoop answer max " + std::to_string(answers.largest) + " cycles (" + std::to_string(answers.largest_ready) +
          " with outbound channels ready) over " + std::to_string(answers.count) +
          " of " + std::to_string(answers.accepted) + " snoops (" + std::to_string(answers.parked) + " parked, " +
          std::to_string(answers.nacked) + " nacked), " + std::to_string(answers.late) + " late";
  if (write(fd, text.data(), text.size()) < 0) return 2;
  close(fd);
  return pass ? 0 : 1;
}

std::map<std::string, std::string> read_known(const std::string& path) {
  std::map<std::string, std::string> known;
  if (path.empty()) return known;
  std::ifstream in(path);
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string name;
    fields >> name;
    std::string build;
    std::streampos after_name = fields.tellg();
    fields >> build;
    if (build != "large" && build != "small") {
      build.clear();
      fields.clear();
      fields.seekg(after_name);
    }
    std::string reason;
    std::getline(fields, reason);
    size_t start = reason.find_first_not_of(" \t");
    reason = start == std::string::npos ? "" : reason.substr(start);
    // an entry that names a build holds only for that build
    if (!build.empty() && build != kBuildName) continue;
    if (!name.empty() && !reason.empty()) known[name] = reason;
  }
  return known;
}

// A tagged entry covers one kind of failure only. A change-time failure is a change that
// took longer than the limit, which a test reports only when every other check passed.
// A reason with a quoted text covers only a first failure that contains the text.
bool known_covers(const std::string& reason, const std::string& detail, bool answer_only) {
  if (reason.rfind(kAnswerOnlyTag, 0) == 0) return answer_only;
  if (answer_only) return false;
  size_t colon = detail.find(": ");
  std::string first = detail;
  if (colon != std::string::npos) {
    size_t end = detail.find("; ", colon + 2);
    first = detail.substr(colon + 2, end == std::string::npos ? end : end - colon - 2);
  }
  size_t open = reason.find('"');
  size_t close = open == std::string::npos ? open : reason.find('"', open + 1);
  if (close != std::string::npos) return first.find(reason.substr(open + 1, close - open - 1)) != std::string::npos;
  if (reason.rfind(kChangeTimeTag, 0) == 0)
    return detail.rfind("cycle ", 0) == 0 && first.find(" from the write to done") != std::string::npos;
  return true;
}

}  // namespace

std::vector<TestCase> seed_tests(const std::vector<TestCase>& every);
TestCase reseeded(const TestCase& base, uint64_t seed, const std::string& name = "");

int main(int argc, char** argv) {
  std::vector<std::string> names;
  int jobs = 1;
  int timeout = 900;
  std::string log_dir = ".";
  std::string known_path;
  bool list = false;
  bool seed_given = false;
  uint64_t seed = 0;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--jobs" && i + 1 < argc) jobs = std::max(1, std::atoi(argv[++i]));
    else if (arg == "--log" && i + 1 < argc) log_dir = argv[++i];
    else if (arg == "--known" && i + 1 < argc) known_path = argv[++i];
    else if (arg == "--timeout" && i + 1 < argc) timeout = std::atoi(argv[++i]);
    else if (arg == "--list") list = true;
    else if (arg == "--seed" && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
      seed_given = true;
    }
    else if (arg.rfind("+", 0) == 0) continue;
    else names.push_back(arg);
  }
  Verilated::commandArgs(argc, argv);
  command_line.argc = argc;
  command_line.argv = argv;

  std::vector<TestCase> every = all_tests();
  for (TestCase& test : path_tests()) every.push_back(test);
  for (TestCase& test : seed_tests(every)) every.push_back(test);
  std::vector<TestCase> tests;
  for (TestCase& test : every)
    if (names.empty() || std::find(names.begin(), names.end(), test.name) != names.end()) tests.push_back(test);

  // a given seed replaces the test's own, and the test keeps its other settings
  if (seed_given)
    for (TestCase& test : tests) test = reseeded(test, seed);
  if (list) {
    for (TestCase& test : tests) std::cout << test.name << " " << test.seed << "\n";
    return 0;
  }
  if (tests.empty()) {
    std::cout << "no test matches\n0 passed, 1 failed\n";
    return 1;
  }
  mkdir(log_dir.c_str(), 0755);
  auto known = read_known(known_path);

  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  SnoopAnswerFigure run_answers;
  std::string snoop_answer_test;
  int without_figure = 0;
  int late_tests = 0;
  size_t next = 0;
  std::vector<Running> running;
  auto report = [&](const Running& run, const std::string& given) {
    std::string result = given;

    // every test that ran must bring back the answer checker's figure
    static const std::string kSnoopKey = "; snoop answer max ";
    size_t at = result.rfind(kSnoopKey);
    SnoopAnswerFigure answers;
    unsigned long long fields[7] = {0, 0, 0, 0, 0, 0, 0};
    bool answer_only = false;
    if (at != std::string::npos &&
        std::sscanf(result.c_str() + at + kSnoopKey.size(),
                    "%llu cycles (%llu with outbound channels ready) over %llu of %llu snoops (%llu parked, %llu nacked), "
                    "%llu late",
                    &fields[0], &fields[1], &fields[2], &fields[3], &fields[4], &fields[5], &fields[6]) == 7) {
      answers.largest = fields[0];
      answers.largest_ready = fields[1];
      answers.count = fields[2];
      answers.accepted = fields[3];
      answers.parked = fields[4];
      answers.nacked = fields[5];
      answers.late = fields[6];
      if (answers.largest > run_answers.largest || snoop_answer_test.empty()) snoop_answer_test = run.name;
      run_answers.largest = std::max(run_answers.largest, answers.largest);
      run_answers.largest_ready = std::max(run_answers.largest_ready, answers.largest_ready);
      run_answers.count += answers.count;
      run_answers.accepted += answers.accepted;
      run_answers.parked += answers.parked;
      run_answers.nacked += answers.nacked;
      run_answers.late += answers.late;
      bool answer_late = answers.largest > kSnoopAnswerLimit || answers.late > 0;
      if (answer_late) late_tests++;
      if (answer_late && result.rfind("PASS", 0) == 0) {
        answer_only = true;
        result = "FAIL snoop answer " + std::to_string(answers.largest) + " cycles, above " +
                 std::to_string(kSnoopAnswerLimit) + ": " + result.substr(5);
      }
    } else {
      without_figure++;
      if (result.rfind("PASS", 0) == 0)
        result = "FAIL no snoop answer figure in the result: " + result.substr(5);
      else
        result += "; no snoop answer figure";
    }
    bool pass = result.rfind("PASS", 0) == 0;
    std::string detail = result.size() > 5 ? result.substr(5) : "no result (crashed)";
    if (pass) {
      passed++;
      std::cout << "PASS " << run.name << " (seed " << run.seed << "): " << detail << std::endl;
    } else if (known.count(run.name) && known_covers(known[run.name], detail, answer_only)) {
      known_failed++;
      std::cout << "KNOWN " << run.name << " (seed " << run.seed << "): " << detail << " [known: " << known[run.name] << "]"
                << std::endl;
    } else {
      failed++;
      std::string note = known.count(run.name) ? " [known only for: " + known[run.name] + "]" : "";
      std::cout << "FAIL " << run.name << " (seed " << run.seed << "): " << detail << note << std::endl;
    }
  };
  while (next < tests.size() || !running.empty()) {
    while (next < tests.size() && static_cast<int>(running.size()) < jobs) {
      const TestCase& test = tests[next++];
      int fds[2];
      if (pipe(fds) != 0) return 2;
      std::string log_path = log_dir + "/" + test.name + ".log";
      std::cout.flush();
      pid_t pid = fork();
      if (pid == 0) {
        close(fds[0]);
        _exit(run_child(test, log_path, fds[1]));
      }
      close(fds[1]);
      fcntl(fds[0], F_SETFL, O_NONBLOCK);
      running.push_back({pid, fds[0], test.name, test.seed, std::chrono::steady_clock::now(), ""});
    }
    for (size_t i = 0; i < running.size();) {
      Running& run = running[i];
      char buffer[4096];
      ssize_t got;
      while ((got = read(run.pipe_fd, buffer, sizeof buffer)) > 0) run.output.append(buffer, static_cast<size_t>(got));
      int status = 0;
      pid_t done = waitpid(run.pid, &status, WNOHANG);
      double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - run.start).count();
      if (done == 0 && seconds > timeout) {
        kill(run.pid, SIGKILL);
        waitpid(run.pid, &status, 0);
        close(run.pipe_fd);
        report(run, "FAIL timeout after " + std::to_string(timeout) + " s");
        running.erase(running.begin() + static_cast<long>(i));
        continue;
      }
      if (done == run.pid) {
        while ((got = read(run.pipe_fd, buffer, sizeof buffer)) > 0) run.output.append(buffer, static_cast<size_t>(got));
        close(run.pipe_fd);
        std::string result = run.output;
        if (result.empty())
          result = "FAIL crashed (" + std::string(WIFSIGNALED(status) ? strsignal(WTERMSIG(status)) : "exit") +
                   "), see " + log_dir + "/" + run.name + ".log";
        report(run, result);
        running.erase(running.begin() + static_cast<long>(i));
        continue;
      }
      ++i;
    }
    usleep(20000);
  }
  std::cout << "snoop answer to an unlocked line: largest " << run_answers.largest << " cycles (limit "
            << kSnoopAnswerLimit << (snoop_answer_test.empty() ? "" : ", in " + snoop_answer_test) << "), "
            << run_answers.largest_ready << " with outbound channels ready, "
            << run_answers.count << " of " << run_answers.accepted << " snoops measured, " << run_answers.parked
            << " parked, " << run_answers.nacked << " nacked, " << run_answers.late << " late in " << late_tests
            << " tests, " << without_figure << " tests without a figure"
            << std::endl;
  if (known_failed) std::cout << known_failed << " known failures" << std::endl;
  std::cout << passed << " passed, " << failed << " failed" << std::endl;
  return failed ? 1 : 0;
}
