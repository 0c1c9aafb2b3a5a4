#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace qch {

class Controller {
 public:
  enum class Answer { kNone, kAccepted, kDenied };

  bool qreqn() const { return qreqn_; }
  void request() { qreqn_ = false; }
  void release() { qreqn_ = true; }

  // Called at each rising edge with the device's pins seen before it.
  void clock(bool rst_n, bool qacceptn, bool qdeny, bool qactive, uint64_t cycle) {
    if (!rst_n) {
      if (!qacceptn || qdeny || qactive) violation(cycle, "QACCEPTn low, QDENY or QACTIVE high during reset");
      if (!qreqn_) violation(cycle, "QREQn driven low during reset");
    } else {
      if (!qacceptn && qdeny) violation(cycle, "QACCEPTn and QDENY asserted together");
      if (qacceptn_ && !qacceptn && qreqn_) violation(cycle, "QACCEPTn fell while QREQn was high");
      if (!qacceptn_ && qacceptn && !qreqn_) violation(cycle, "QACCEPTn rose while QREQn was low");
      if (!qdeny_ && qdeny && qreqn_) violation(cycle, "QDENY rose while QREQn was high");
      if (qdeny_ && !qdeny && !qreqn_) violation(cycle, "QDENY fell while QREQn was low");
      if (qreqn_ != last_qreqn_) answer_ = Answer::kNone;
      if (!qreqn_ && !qacceptn) answer_ = Answer::kAccepted;
      if (!qreqn_ && qdeny) answer_ = Answer::kDenied;
    }
    last_qreqn_ = qreqn_;
    qacceptn_ = qacceptn;
    qdeny_ = qdeny;
    qactive_ = qactive;
  }

  Answer answer() const { return answer_; }
  bool qacceptn() const { return qacceptn_; }
  bool qdeny() const { return qdeny_; }
  bool qactive() const { return qactive_; }
  const std::vector<std::string>& violations() const { return violations_; }

 private:
  void violation(uint64_t cycle, const std::string& text) {
    if (violations_.size() < 20) violations_.push_back("cycle " + std::to_string(cycle) + ": " + text);
  }

  bool qreqn_ = true;
  bool last_qreqn_ = true;
  bool qacceptn_ = true;
  bool qdeny_ = false;
  bool qactive_ = false;
  Answer answer_ = Answer::kNone;
  std::vector<std::string> violations_;
};

}  // namespace qch
