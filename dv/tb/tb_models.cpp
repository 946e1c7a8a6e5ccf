// Controller, completer, consumer, producer and register models

#include <algorithm>
#include <cstdio>

#include "gfr_host_mem.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

using gfr_ref::u128;

// Request struct fields, from the least significant bit
constexpr int REQ_FUNC_LSB = 0;
constexpr int REQ_ID_LSB = 4;
constexpr int REQ_LEN_LSB = 20;
constexpr int REQ_ADDR_LSB = 33;
constexpr int REQ_TAG_LSB = 97;

// Completion header fields
constexpr int HDR_LEN_DW_LSB = 0;
constexpr int HDR_LOWER_ADDR_LSB = 11;
constexpr int HDR_BYTE_COUNT_LSB = 18;
constexpr int HDR_POISONED_LSB = 31;
constexpr int HDR_STATUS_LSB = 32;
constexpr int HDR_REQ_ID_LSB = 35;
constexpr int HDR_TAG_LSB = 51;

// Descriptor fields
constexpr int DESC_ADDR_LSB = 0;
constexpr int DESC_LEN_LSB = 64;
constexpr int DESC_STREAM_LSB = 96;
constexpr int DESC_FUNC_LSB = 104;
constexpr int DESC_IRQ_LSB = 112;
constexpr int DESC_GUARD_LSB = 113;
constexpr int DESC_GUARD_4K_LSB = 114;
constexpr int DESC_USER_LSB = 120;

// Bytes of a DW that the request did not cover
constexpr uint8_t FILL_BYTE = 0xEE;

// Held pieces wait until the test retimes them
constexpr uint64_t HOLD_CYCLES = 100000000;

//
// Controller
//

void Controller::reset() {
  limit_ = static_cast<uint8_t>(initial_limit);
  consumed_ = 0;
  limit_last_ = limit_;
  limit_before_last_ = limit_;
  presented_ = false;
  outstanding_ = 0;
  ready_ = false;
  busy_ = false;
  returns_.clear();
}

void Controller::drive(Env& env) {
  limit_before_last_ = limit_last_;
  limit_last_ = limit_;
  for (auto it = returns_.begin(); it != returns_.end();) {
    if (*it <= env.cycle && !hold_limit) {
      limit_++;
      if (outstanding_ > 0) outstanding_--;
      it = returns_.erase(it);
    } else {
      ++it;
    }
  }
  ready_ = !env.in_reset() && env.uniform() < ready_prob;
  env.top->np_credit_limit = limit_;

  // Settle the request port on the new limit before looking at whose request it holds
  if (refuse_func >= 0) {
    env.top->eval();
    if (env.top->rd_req_valid && get_bits(env.top->rd_req, REQ_FUNC_LSB, 4) == static_cast<uint64_t>(refuse_func)) {
      ready_ = false;
    }
  }
  env.top->rd_req_ready = ready_;
}

void Controller::observe(Env& env) {
  Vgfr_top& top = *env.top;
  Request request;
  request.func = static_cast<unsigned>(get_bits(top.rd_req, REQ_FUNC_LSB, 4));
  request.req_id = static_cast<unsigned>(get_bits(top.rd_req, REQ_ID_LSB, 16));
  request.length = static_cast<uint32_t>(get_bits(top.rd_req, REQ_LEN_LSB, 13));
  request.addr = get_bits(top.rd_req, REQ_ADDR_LSB, 64);
  request.tag = static_cast<unsigned>(get_bits(top.rd_req, REQ_TAG_LSB, 10));
  request.cycle = env.cycle;

  // The port is busy while a request is presented or no NP credit is left, because a read
  // can wait in either state after it was cut and took its function's timeout
  const bool busy = top.rd_req_valid || static_cast<uint8_t>(limit_ - consumed_) == 0;
  if (busy && !busy_) busy_from_ = env.cycle;
  busy_ = busy;
  request.busy_from = busy_from_;

  // Check valid held and request stable
  if (env.req_hold_ && (!top.rd_req_valid || request.addr != env.req_hold_addr_ || request.tag != env.req_hold_tag_)) {
    env.error("read request withdrawn or changed before ready (tag %u)", env.req_hold_tag_);
  }
  env.req_hold_ = top.rd_req_valid && !top.rd_req_ready;
  env.req_hold_addr_ = request.addr;
  env.req_hold_tag_ = request.tag;

  // Check a new request was charged against a limit given before it entered the skid. It
  // entered at least one cycle before it is presented and saw the limit of the cycle before that.
  const bool first_cycle = top.rd_req_valid && !presented_;
  presented_ = top.rd_req_valid && !top.rd_req_ready;
  const unsigned charged_window = static_cast<uint8_t>(limit_before_last_ - consumed_);
  if (first_cycle && (charged_window < 1 || charged_window > NP_WINDOW)) {
    env.error("read request tag %u presented with %u requests taken and NP limit %u two cycles before", request.tag,
              consumed_, limit_before_last_);
  }
  if (!top.rd_req_valid || !top.rd_req_ready) return;

  // Check the engine stays inside its NP credit window
  const unsigned window = static_cast<uint8_t>(limit_ - consumed_);
  if (window < 1 || window > NP_WINDOW) {
    env.error("read request sent with NP limit %u and %u consumed", limit_, consumed_);
  }
  consumed_++;
  outstanding_++;
  if (credit_at_forward) give_back(env.cycle + forward_delay);
  env.progress();
  env.on_request(request);
}

//
// Completer and switch
//

uint64_t completion_header(const Packet& packet) {
  uint64_t header = 0;
  put_bits(header, HDR_LEN_DW_LSB, 11, packet.length_dw);
  put_bits(header, HDR_LOWER_ADDR_LSB, 7, packet.lower_addr);
  put_bits(header, HDR_BYTE_COUNT_LSB, 13, packet.byte_count);
  put_bits(header, HDR_POISONED_LSB, 1, packet.poisoned ? 1 : 0);
  put_bits(header, HDR_STATUS_LSB, 3, packet.status);
  put_bits(header, HDR_REQ_ID_LSB, 16, packet.req_id);
  put_bits(header, HDR_TAG_LSB, 10, packet.tag);
  return header;
}

void Completer::reset() {
  flows_.clear();
  tag_pending_.assign(1024, 0);
  quar_left_.assign(1024, -1);
  issued_on_.assign(TDEST_STREAMS, std::vector<std::pair<uint64_t, unsigned>>());
  tokens_ = 0.0;
  active_ = false;
  valid_ = false;
  active_flow_ = nullptr;
  last_serial_ = 0;
}

size_t Completer::pending() const {
  size_t total = 0;
  for (const auto& flow : flows_) total += flow->packets.size() + 1;
  return total;
}

size_t Completer::ready_beats(uint64_t now) const {
  size_t total = 0;
  for (const auto& flow : flows_) {
    if (flow->ready > now) continue;
    for (const auto& packet : flow->packets) {
      total += std::max<size_t>(1, (packet.length_dw * 4 + CFG.data_bytes - 1) / CFG.data_bytes);
    }
  }
  return total;
}

std::string Completer::describe() const {
  std::string text;
  char line[160];
  for (const auto& flow : flows_) {
    std::snprintf(line, sizeof line, "  flow tag %u ready %llu packets %zu read 0x%llx issue %u\n", flow->tag,
                  static_cast<unsigned long long>(flow->ready), flow->packets.size(),
                  static_cast<unsigned long long>(flow->read_addr), flow->issue);
    text += line;
  }
  return text;
}

void Completer::accept(Env& env, const Request& request) {
  stats.requests++;
  gfr_ref::RequestView view;
  const std::string problem = env.ref.on_request(request.addr, request.length, request.func, view);
  const bool tag_in_range = request.tag >= TAG_BASE && request.tag < TAG_BASE + CFG.tags;
  if (!tag_in_range) {
    env.error("read request tag %u outside the issued range", request.tag);
  } else if (tag_pending_[request.tag] > drop_orphans(env, request.tag)) {
    env.error("tag %u issued again while %u of its completions are still to come", request.tag,
              tag_pending_[request.tag]);
  }
  if (request.func < CFG.funcs && request.req_id != env.req_id[request.func]) {
    env.error("read request of function %u carries requester ID 0x%04x, expected 0x%04x", request.func,
              request.req_id, env.req_id[request.func]);
  }

  if (request.tag < quar_left_.size()) quar_left_[request.tag] = -1;
  std::unique_ptr<Flow> flow(new Flow);
  flow->serial = next_serial_++;
  flow->tag = request.tag;
  flow->read_addr = request.addr;
  flow->length = request.length;
  flow->func = request.func;
  flow->issue_cycle = env.cycle;
  const bool leftover = !problem.empty() && env.ref.skid_leftover(request.addr, request.length, request.func);
  if (!problem.empty() && !leftover) {
    env.error("bad read request tag %u: %s", request.tag, problem.c_str());
    flow->ready = env.cycle + cfg.delay_min;
    flows_.push_back(std::move(flow));
    return;
  }

  // Serve a read that left the skid after its descriptor ended; its completions come back late
  if (leftover) {
    stats.leftovers++;
    env.note("read 0x%llx tag %u taken from the skid after its descriptor ended", static_cast<unsigned long long>(request.addr),
             request.tag);
  } else {
    flow->issue = view.read->issues;
    if (!view.reissue) issued_at[request.addr] = env.cycle;
    if (view.reissue) {
      stats.reissues++;
      if (!env.allow_reissue) env.error("unexpected reissue of read 0x%llx", static_cast<unsigned long long>(request.addr));
    }
  }

  FaultPlan plan;
  if (policy && !leftover) plan = policy(request, view);
  const unsigned delay =
      plan.delay >= 0 ? static_cast<unsigned>(plan.delay) : static_cast<unsigned>(env.range(cfg.delay_min, cfg.delay_max));
  flow->ready = env.cycle + delay;
  flow->burst = plan.burst;

  // Cut at the read completion boundary
  std::vector<Packet> pieces;
  const unsigned rcb = plan.rcb > 0 ? plan.rcb : cfg.rcb;
  const unsigned max_payload = plan.max_payload > 0 ? plan.max_payload : cfg.max_payload;
  const u128 end = static_cast<u128>(request.addr) + request.length;
  u128 start = request.addr;
  while (start < end) {
    u128 piece_end = std::min<u128>((start / rcb + 1) * rcb, end);
    if (max_payload > rcb) {
      const unsigned extra = static_cast<unsigned>(env.range(0, max_payload / rcb - 1));
      piece_end = std::min<u128>(piece_end + static_cast<u128>(extra) * rcb, end);
    }
    if (plan.cut_at > start && plan.cut_at < piece_end) piece_end = plan.cut_at;
    Packet packet;
    packet.tag = request.tag;
    packet.req_id = request.req_id;
    packet.addr = static_cast<uint64_t>(start);
    packet.bytes = static_cast<uint32_t>(piece_end - start);
    packet.byte_count = static_cast<uint32_t>(end - start);
    packet.lower_addr = static_cast<unsigned>(start & 0x7F);
    packet.length_dw = static_cast<uint32_t>((piece_end + 3) / 4 - start / 4);
    packet.final_piece = piece_end == end;
    packet.serial = flow->serial;
    pieces.push_back(packet);
    start = piece_end;
  }

  // Apply the faults
  gfr_ref::ReadOutcome outcome;
  outcome.err_off = request.length;
  bool complete = !plan.drop && !plan.final_first && !plan.late;
  if (plan.poison_piece >= 0 && plan.poison_piece < static_cast<int>(pieces.size())) {
    Packet& piece = pieces[plan.poison_piece];
    piece.poisoned = true;
    const uint32_t offset = static_cast<uint32_t>(piece.addr - request.addr);
    outcome.poisoned.push_back(std::make_pair(offset, offset + piece.bytes));
  }
  if (plan.err_piece >= 0 && plan.err_piece < static_cast<int>(pieces.size())) {
    Packet& piece = pieces[plan.err_piece];
    piece.status = plan.err_status;
    piece.poisoned = false;
    piece.length_dw = 0;
    piece.bytes = 0;
    piece.final_piece = true;
    outcome.err_off = static_cast<uint32_t>(piece.addr - request.addr);
    outcome.err = plan.err_status == STATUS_UR ? gfr_ref::ERR_UR : gfr_ref::ERR_CA;
    pieces.resize(plan.err_piece + 1);
    std::vector<std::pair<uint32_t, uint32_t>> kept;
    for (const auto& range : outcome.poisoned) {
      if (range.first < outcome.err_off) kept.push_back(range);
    }
    outcome.poisoned = kept;
  }
  if (plan.drop) {
    pieces.clear();
    stats.drops++;
  }
  if (plan.final_first && pieces.size() >= 2) {
    Packet final_piece = pieces.back();
    pieces.pop_back();
    pieces.insert(pieces.begin(), final_piece);
    pieces.front().bogus = BOGUS_OUT_OF_ORDER;
  }
  for (auto& piece : pieces) piece.late = plan.late;

  // Add a discarded copy ahead of a real piece
  if (plan.bogus != BOGUS_NONE && !pieces.empty() && plan.bogus != BOGUS_UNEXPECTED) {
    const int index = std::min<int>(plan.bogus_piece, static_cast<int>(pieces.size()) - 1);
    Packet copy = pieces[index];
    copy.bogus = plan.bogus;
    copy.final_piece = false;
    bool usable = copy.status == STATUS_SC;
    switch (plan.bogus) {
      case BOGUS_WRONG_REQ:
        copy.req_id ^= 0x8000;
        break;
      case BOGUS_BYTE_COUNT:
        copy.byte_count += 4;
        break;
      case BOGUS_LOWER_ADDR:
        copy.lower_addr = (copy.lower_addr + 4) & 0x7F;
        break;
      case BOGUS_LENGTH:
        // Send no copy of a non-final piece whose extra DW reaches the byte count. That copy is
        // a well-formed final completion, which the engine must take with its fill bytes.
        copy.length_dw += 1;
        usable = usable && (pieces[index].final_piece || copy.length_dw * 4 - (copy.lower_addr & 3) < copy.byte_count);
        break;
      case BOGUS_ZERO_LENGTH:
        copy.length_dw = 0;
        copy.bytes = 0;
        break;
      case BOGUS_BOUNDARY:
        usable = usable && !pieces[index].final_piece && copy.bytes > 4;
        copy.bytes -= 4;
        copy.length_dw -= 1;
        break;
      case BOGUS_OUT_OF_ORDER:
        usable = usable && index + 1 < static_cast<int>(pieces.size()) && pieces[index + 1].status == STATUS_SC;
        if (usable) {
          copy = pieces[index + 1];
          copy.bogus = BOGUS_OUT_OF_ORDER;
          copy.final_piece = false;
        }
        break;
      default:
        usable = false;
        break;
    }
    if (usable) pieces.insert(pieces.begin() + index, copy);
  }
  if (plan.bogus == BOGUS_UNEXPECTED) inject_unexpected(env, static_cast<unsigned>(env.range(0, 255)), flow->ready);

  // Split off the held pieces into a flow of their own, which returns no NP credit
  if (plan.hold_from >= 0 && plan.hold_from < static_cast<int>(pieces.size())) {
    std::unique_ptr<Flow> held(new Flow(*flow));
    held->serial = next_serial_++;
    held->ready = env.cycle + HOLD_CYCLES;
    held->credit_returned = true;
    held->records = false;
    for (size_t i = plan.hold_from; i < pieces.size(); ++i) {
      pieces[i].late = true;
      pieces[i].serial = held->serial;
      held->packets.push_back(pieces[i]);
    }
    pieces.resize(plan.hold_from);
    complete = false;
    if (tag_in_range) tag_pending_[request.tag] += static_cast<unsigned>(held->packets.size());
    flows_.push_back(std::move(held));
  }

  flow->records = complete;
  flow->outcome = outcome;
  for (auto& piece : pieces) flow->packets.push_back(piece);
  if (tag_in_range) tag_pending_[request.tag] += static_cast<unsigned>(flow->packets.size());

  // Count the completions that end the read, wherever they are held
  std::vector<uint64_t> serials(1, flow->serial);
  unsigned real_pieces = 0;
  bool ends_read = false;
  for (const auto& other : flows_) {
    if (other->serial > flow->serial) serials.push_back(other->serial);
  }
  for (const auto& piece : flow->packets) {
    if (piece.bogus != BOGUS_NONE) continue;
    real_pieces++;
    ends_read = ends_read || piece.final_piece;
  }
  for (size_t i = 1; i < serials.size(); ++i) {
    for (const auto& other : flows_) {
      if (other->serial != serials[i]) continue;
      for (const auto& piece : other->packets) {
        if (piece.bogus != BOGUS_NONE) continue;
        real_pieces++;
        ends_read = ends_read || piece.final_piece;
      }
    }
  }
  if (!leftover) env.expiry.on_issue(env, request, view, serials, real_pieces, ends_read);
  flows_.push_back(std::move(flow));

  // Keep the issue for the abort window of its stream, dropping those that can no longer expire.
  // A read taken from the skid after its descriptor ended has no descriptor left to follow.
  if (leftover) return;
  std::vector<std::pair<uint64_t, unsigned>>& issued = issued_on_[view.desc->desc.stream];
  issued.push_back(std::make_pair(request.addr, view.read->issues));
  if (issued.size() > 2 * CFG.tags) {
    issued.erase(std::remove_if(issued.begin(), issued.end(),
                                [&](const std::pair<uint64_t, unsigned>& read) {
                                  return issue_expiry(env, read.first, read.second) == gfr_ref::RefModel::NO_CYCLE;
                                }),
                 issued.end());
  }
}

void Completer::inject_unexpected(Env& env, unsigned tag, uint64_t when) {
  std::unique_ptr<Flow> flow(new Flow);
  flow->serial = next_serial_++;
  flow->tag = tag;
  flow->ready = when;
  flow->credit_returned = true;
  Packet packet;
  packet.tag = tag;
  packet.req_id = env.req_id.empty() ? 0x100 : env.req_id[0];
  packet.addr = 0x1000;
  packet.bytes = 64;
  packet.byte_count = 64;
  packet.lower_addr = 0;
  packet.length_dw = 16;
  packet.bogus = BOGUS_UNEXPECTED;
  packet.serial = flow->serial;
  flow->packets.push_back(packet);
  flows_.push_back(std::move(flow));
}

// Drop the completions still queued on a tag whose quarantine count has run out, or may have run
// out after a copy that raced a reset or an abort, since the engine has now given the tag to a
// new read. Returns how many of the tag's completions may still be counted as pending, which is
// the one on the port if it is one of them.
unsigned Completer::drop_orphans(Env& env, unsigned tag) {
  unsigned dropped = 0;
  for (auto& flow : flows_) {
    if (flow->tag != tag || !(flow->may_free || flow->freed) || flow->packets.empty()) continue;
    dropped += static_cast<unsigned>(flow->packets.size());
    flow->packets.clear();
    flow->records = false;
  }
  if (dropped > 0) {
    tag_pending_[tag] -= std::min(tag_pending_[tag], dropped);
    stats.orphans += dropped;
    env.note("tag %u given to a new read at cycle %llu after its quarantine count ran out, %u completions of "
             "the old read dropped",
             tag, static_cast<unsigned long long>(env.cycle), dropped);
  }
  const bool on_port = active_ && active_flow_ != nullptr && active_flow_->tag == tag &&
                       (active_flow_->may_free || active_flow_->freed);
  return on_port ? 1 : 0;
}

// Bytes a completion takes off its quarantined tag's count. Only a completion well formed for its
// read counts, whatever the bytes counted so far, so a malformed copy never ends a quarantine.
uint32_t Completer::late_credit(const Env& env, const Packet& packet, const Flow& flow) const {
  if (packet.status != STATUS_SC || packet.length_dw == 0) return 0;
  if (flow.func >= env.req_id.size() || packet.req_id != env.req_id[flow.func]) return 0;
  if (packet.byte_count > flow.length) return 0;
  const unsigned implied = static_cast<unsigned>((flow.read_addr + flow.length - packet.byte_count) & 0x7F);
  if (packet.lower_addr != implied) return 0;
  const uint32_t offset = packet.lower_addr & 3;
  if (packet.length_dw > (offset + packet.byte_count + 3) / 4) return 0;
  const uint32_t payload = packet.length_dw * 4 - offset;

  // A completion short of its byte count must end on a 64-byte boundary (capture cause 7)
  if (payload < packet.byte_count && (packet.lower_addr + payload) % 64 != 0) return 0;
  return std::min(payload, packet.byte_count);
}

// Take a late completion's bytes off its tag's count. Returns whether the count had already run
// out, which leaves the tag free and the completion unexpected.
bool Completer::take_quarantined(uint32_t credit) {
  int64_t& left = quar_left_[packet_.tag];
  if (left < 0) left = expected_bytes(*active_flow_);
  if (left == 0) return true;
  left = std::max<int64_t>(0, left - credit);
  if (left > 0) return false;

  // Mark the read's flows, whose completions still queued now find the tag free
  for (auto& flow : flows_) {
    if (flow->tag == active_flow_->tag && flow->read_addr == active_flow_->read_addr &&
        flow->issue == active_flow_->issue) {
      flow->freed = true;
    }
  }
  return false;
}

bool Completer::retime(uint64_t read_addr, unsigned issue, uint64_t ready, bool prompt) {
  for (auto& flow : flows_) {
    if (flow->read_addr == read_addr && flow->issue == issue && !flow->packets.empty()) {
      flow->ready = ready;
      flow->prompt = prompt;

      // A prompt flow is judged as it is sent, like any other, not as a held late one
      if (prompt) {
        for (auto& packet : flow->packets) packet.late = false;
      }
      return true;
    }
  }
  return false;
}

bool Completer::send_held(uint64_t read_addr, unsigned issue, size_t index, uint64_t ready,
                          const std::function<void(Packet&)>& change) {
  for (auto& flow : flows_) {
    if (flow->read_addr != read_addr || flow->issue != issue || index >= flow->packets.size()) continue;
    std::unique_ptr<Flow> single(new Flow);
    single->serial = next_serial_++;
    single->tag = flow->tag;
    single->read_addr = flow->read_addr;
    single->issue = flow->issue;
    single->issue_cycle = flow->issue_cycle;
    single->length = flow->length;
    single->func = flow->func;
    single->ready = ready;
    single->credit_returned = true;
    single->records = false;

    // Keep the packet's serial, so the expiry check still follows a moved completion
    Packet packet = flow->packets[index];
    if (change) {
      change(packet);
      if (packet.tag < tag_pending_.size()) tag_pending_[packet.tag]++;
    } else {
      flow->packets.erase(flow->packets.begin() + static_cast<long>(index));
    }
    single->packets.push_back(packet);
    flows_.push_back(std::move(single));
    return true;
  }
  return false;
}

void Completer::finish_flow(Env& env, Flow& flow) {
  if (flow.finished) return;
  flow.finished = true;
  if (!flow.credit_returned) {
    flow.credit_returned = true;
    if (!env.controller.credit_at_forward) env.controller.give_back(env.cycle + 1);
  }
  if (!flow.records) return;

  // Record the outcome only for the newest issue of a read the engine still wants
  gfr_ref::DescEntry* desc = env.ref.find(flow.read_addr);
  if (desc == nullptr || desc->doom == gfr_ref::DOOM_SURE) return;
  auto it = desc->reads.find(flow.read_addr);
  if (it == desc->reads.end() || it->second.issues != flow.issue) return;
  env.ref.record(it->second, flow.outcome);
  finished_at[flow.read_addr] = env.cycle;
  last_finish = env.cycle;
  last_finish_serial = flow.serial;
}

bool Completer::quarantined_flow(Env& env, const Flow& flow) const {
  gfr_ref::DescEntry* desc = env.ref.find(flow.read_addr);
  if (desc == nullptr) return true;
  auto it = desc->reads.find(flow.read_addr);
  if (it == desc->reads.end() || it->second.issues != flow.issue) return true;
  return desc->doom == gfr_ref::DOOM_SURE && start_cycle_ > env.reset_grace_end_[desc->desc.func];
}

int64_t Completer::expected_bytes(const Flow& flow) const {
  int64_t bytes = flow.length;
  for (const auto& other : flows_) {
    if (other->tag == flow.tag && other->read_addr == flow.read_addr && other->issue == flow.issue) bytes -= other->sent_bytes;
  }
  return std::max<int64_t>(0, bytes);
}

void Completer::start_packet(Env& env) {
  // Find the prompt flows, which start in their own cycle ahead of every other flow
  Flow* prompt_flow = nullptr;
  uint64_t next_prompt = UINT64_MAX;
  for (auto& flow : flows_) {
    if (!flow->prompt || flow->packets.empty()) continue;
    if (flow->ready > env.cycle) {
      next_prompt = std::min(next_prompt, flow->ready);
    } else if (prompt_flow == nullptr || flow->ready < prompt_flow->ready) {
      prompt_flow = flow.get();
    }
  }

  Flow* chosen = nullptr;
  if (prompt_flow != nullptr) {
    chosen = prompt_flow;
  } else if (active_flow_ != nullptr && active_flow_->burst && !active_flow_->packets.empty()) {
    chosen = active_flow_;
  } else {
    std::vector<Flow*> eligible;
    for (auto& flow : flows_) {
      if (flow->ready > env.cycle || flow->packets.empty()) continue;
      if (defer && defer(flow->read_addr)) continue;
      eligible.push_back(flow.get());
    }
    if (eligible.empty()) return;
    if (cfg.runs) {
      for (Flow* flow : eligible) {
        if (flow->serial == last_serial_) chosen = flow;
      }
    }
    if (chosen == nullptr && cfg.rotation > 0) {
      std::sort(eligible.begin(), eligible.end(), [](const Flow* a, const Flow* b) { return a->serial < b->serial; });
      if (eligible.size() > cfg.rotation) eligible.resize(cfg.rotation);
      chosen = eligible.front();
      for (Flow* flow : eligible) {
        if (flow->serial > last_serial_) {
          chosen = flow;
          break;
        }
      }
    } else if (chosen == nullptr && cfg.in_order) {
      chosen = *std::min_element(eligible.begin(), eligible.end(),
                                 [](const Flow* a, const Flow* b) { return a->serial < b->serial; });
    } else if (chosen == nullptr) {
      chosen = eligible[env.range(0, eligible.size() - 1)];
    }
  }

  // Start no packet that would still be on the port when a prompt flow is due
  const Packet& next = chosen->packets.front();
  const unsigned next_beats = std::max<unsigned>(1, (next.length_dw * 4 + CFG.data_bytes - 1) / CFG.data_bytes);
  if (chosen != prompt_flow && next_prompt != UINT64_MAX && env.cycle + next_beats > next_prompt) return;
  packet_ = chosen->packets.front();
  chosen->packets.pop_front();
  last_serial_ = chosen->serial;
  active_flow_ = chosen;
  active_ = true;
  beat_ = 0;
  beats_ = std::max<unsigned>(1, (packet_.length_dw * 4 + CFG.data_bytes - 1) / CFG.data_bytes);
}

void Completer::drive(Env& env) {
  Vgfr_top& top = *env.top;

  // Finish flows with nothing left to send, and check that none waits past the delay limit
  for (auto it = flows_.begin(); it != flows_.end();) {
    Flow& flow = **it;
    const bool waiting = !flow.packets.empty() && flow.packets.front().bogus != BOGUS_UNEXPECTED;
    if (cfg.delay_limit > 0 && waiting && !flow.overdue && env.cycle - flow.issue_cycle > cfg.delay_limit) {
      flow.overdue = true;
      env.error("read 0x%llx tag %u still has %zu completions to send %llu cycles after its request, past the "
                "completer's limit of %llu",
                static_cast<unsigned long long>(flow.read_addr), flow.tag, flow.packets.size(),
                static_cast<unsigned long long>(env.cycle - flow.issue_cycle),
                static_cast<unsigned long long>(cfg.delay_limit));
    }
    const bool sent = flow.finished || flow.ready <= env.cycle;
    if (flow.packets.empty() && sent && !(active_ && active_flow_ == &flow)) {
      finish_flow(env, flow);
      if (active_flow_ == &flow) active_flow_ = nullptr;
      it = flows_.erase(it);
    } else {
      ++it;
    }
  }

  tokens_ = std::min(tokens_ + cfg.rate, 1.0 + cfg.rate);
  if (env.in_reset()) {
    top.cpl_valid = 0;
    valid_ = false;
    return;
  }
  if (!active_ && tokens_ >= 1.0) start_packet(env);
  valid_ = active_ && tokens_ >= 1.0 && !(beat_ > 0 && env.uniform() < cfg.gap_prob);
  top.cpl_valid = valid_;
  if (!active_) {
    top.cpl_last = 0;
    return;
  }

  // Header on every beat, payload DW 0 in bytes 3:0 of beat 0
  top.cpl_hdr = completion_header(packet_);
  top.cpl_last = beat_ + 1 == beats_;
  const u128 first = packet_.addr;
  const u128 last = first + packet_.bytes;
  const u128 base = first & ~static_cast<u128>(3);
  const uint32_t payload = packet_.length_dw * 4;
  for (unsigned i = 0; i < CFG.data_bytes; ++i) {
    const uint32_t index = beat_ * CFG.data_bytes + i;
    uint8_t value = 0;
    if (index < payload) {
      const u128 addr = base + index;
      if (addr >= first && addr < last) {
        value = gfr_ref::host_byte(static_cast<uint64_t>(addr));
        if (packet_.poisoned) value ^= gfr_ref::POISON_XOR;
      } else {
        value = FILL_BYTE;
      }
    }
    put_byte(top.cpl_data, i, value);
  }
}

void Completer::observe(Env& env) {
  if (!valid_ || !env.top->cpl_ready) return;
  tokens_ -= 1.0;
  env.progress();
  if (beat_ == 0) start_cycle_ = env.cycle;
  beat_++;
  if (beat_ < beats_) return;

  // Packet sent, count what the engine should do with it
  active_ = false;
  stats.sent++;
  if (env.port_log_ != nullptr) {
    std::fprintf(env.port_log_,
                 "%llu completion tag %u addr 0x%llx bytes %u byte_count %u lower 0x%02x dw %u status %u poison %u "
                 "bogus %u\n",
                 static_cast<unsigned long long>(env.cycle), packet_.tag, static_cast<unsigned long long>(packet_.addr),
                 packet_.bytes, packet_.byte_count, packet_.lower_addr, packet_.length_dw, packet_.status,
                 packet_.poisoned ? 1u : 0u, packet_.bogus);
  }
  if (packet_.tag < tag_pending_.size() && tag_pending_[packet_.tag] > 0 && packet_.bogus != BOGUS_UNEXPECTED) {
    tag_pending_[packet_.tag]--;
  }
  bool maybe = false;
  if (!packet_.late && packet_.bogus == BOGUS_NONE && active_flow_ != nullptr) {
    gfr_ref::DescEntry* desc = env.ref.find(active_flow_->read_addr);
    auto it = desc == nullptr ? decltype(desc->reads.end())() : desc->reads.find(active_flow_->read_addr);
    const bool stale = desc == nullptr || it == desc->reads.end() || it->second.issues != active_flow_->issue;
    packet_.late = stale || desc->doom == gfr_ref::DOOM_SURE;

    // A completion whose header comes before the reset's drop step may still be taken
    if (!stale && desc->doom == gfr_ref::DOOM_SURE && start_cycle_ <= env.reset_grace_end_[desc->desc.func]) {
      packet_.late = false;
    }

    // Track what the read has received for the abort prefix rule
    if (!packet_.late) {
      maybe = may_be_ended(env, *desc);
      const uint32_t offset = static_cast<uint32_t>(packet_.addr - active_flow_->read_addr);
      env.ref.deliver(it->second, offset, packet_.bytes, packet_.final_piece || packet_.status != STATUS_SC,
                      active_flow_->outcome);
    }
  }
  // A completion for a quarantined tag is discarded as late before the requester and size
  // checks, and a well-formed one takes its payload off the bytes the tag still expects. Once
  // they reach zero the tag is free, and whatever still comes for it is unexpected.
  bool quarantined = false;
  if (active_flow_ != nullptr && !maybe && packet_.bogus != BOGUS_UNEXPECTED && packet_.tag < quar_left_.size()) {
    quarantined = quarantined_flow(env, *active_flow_);
  }
  const uint32_t credit = active_flow_ == nullptr ? 0 : late_credit(env, packet_, *active_flow_);
  const bool freed = quarantined && take_quarantined(credit);
  if (active_flow_ != nullptr && packet_.bogus == BOGUS_NONE) active_flow_->sent_bytes += packet_.bytes;
  env.expiry.on_sent(env, packet_.serial, packet_.bogus != BOGUS_NONE);
  if (packet_.bogus != BOGUS_NONE) last_bogus = packet_;
  if (freed) {
    stats.bogus[BOGUS_UNEXPECTED]++;
  } else if (quarantined) {
    stats.late++;
  } else if (packet_.bogus != BOGUS_NONE) {
    count_copy(env, credit);
  } else if (maybe) {
    stats.maybe++;
  } else if (packet_.late) {
    stats.late++;
  } else if (packet_.status == STATUS_UR) {
    stats.ur++;
  } else if (packet_.status != STATUS_SC) {
    stats.ca++;
  } else if (packet_.poisoned) {
    stats.poisoned++;
  } else {
    stats.good++;
  }
  if (packet_.bogus == BOGUS_NONE && active_flow_ != nullptr && active_flow_->may_free && (maybe || packet_.late)) {
    stats.maybe_free++;
  }
  classify(env, freed, quarantined, maybe);
  if (active_flow_ != nullptr && active_flow_->packets.empty()) finish_flow(env, *active_flow_);
  if (active_flow_ != nullptr && !active_flow_->burst) active_flow_ = nullptr;
}

// Whether a function reset or a stream abort may already have ended the read when the completion's
// header came. A reset acts from the cycle in which its write is taken. An abort comes only from
// an expiry, so none can have reached a read before the earliest deadline of the stream's reads
// issued since the abort was allowed, including those the abort has already released.
bool Completer::may_be_ended(Env& env, const gfr_ref::DescEntry& desc) const {
  if (desc.doom != gfr_ref::DOOM_NONE) {
    const uint64_t taken = env.reset_taken_cycle(desc.desc.func);
    if (taken != 0 && start_cycle_ >= taken) return true;
  }
  const unsigned stream = desc.desc.stream;
  if (!env.ref.abort_allowed(stream)) return false;
  uint64_t earliest = gfr_ref::RefModel::NO_CYCLE;
  std::vector<std::pair<uint64_t, unsigned>> reads = env.ref.stream_reads(stream);
  reads.insert(reads.end(), issued_on_[stream].begin(), issued_on_[stream].end());
  for (const auto& read : reads) earliest = std::min(earliest, issue_expiry(env, read.first, read.second));
  return start_cycle_ >= earliest;
}

// Earliest cycle at which an issue of a read can expire, or NO_CYCLE once it has been reissued or
// has finished too early to expire
uint64_t Completer::issue_expiry(Env& env, uint64_t read_addr, unsigned issue) const {
  const IssueRecord* record = env.expiry.latest(read_addr);
  if (record == nullptr || record->issue != issue || env.expiry.safe(*record)) return gfr_ref::RefModel::NO_CYCLE;
  return env.expiry.expiry_low(*record, env.cycle);
}

// Start following the issues of a stream that may abort from now on
void Completer::watch_stream(Env& env, unsigned stream) {
  issued_on_[stream] = env.ref.stream_reads(stream);
}

// Class of a completion the engine takes
static unsigned taken_class(const Packet& packet) {
  if (packet.status == STATUS_UR) return CLASS_UR;
  if (packet.status != STATUS_SC) return CLASS_CA;
  return packet.poisoned ? CLASS_POISONED : CLASS_GOOD;
}

// Class of a discarded copy
static unsigned copy_class(unsigned kind) {
  if (kind == BOGUS_UNEXPECTED) return CLASS_UNEXPECTED;
  if (kind == BOGUS_WRONG_REQ) return CLASS_WRONG_REQ;
  return CLASS_MISSIZED;
}

// Enter the completion just sent in the ledger with every class the specification allows for it
void Completer::classify(Env& env, bool freed, bool quarantined, bool maybe) {
  const Flow* flow = active_flow_;
  const bool injected = flow == nullptr || packet_.bogus == BOGUS_UNEXPECTED;
  const unsigned func = injected || flow->func >= CFG.funcs ? CplLedger::NO_FUNC : flow->func;
  ClassSet set = 0;
  if (freed) {
    set = class_bit(CLASS_UNEXPECTED);
  } else if (quarantined) {
    set = class_bit(CLASS_LATE);
  } else if (packet_.bogus != BOGUS_NONE) {
    set = class_bit(copy_class(packet_.bogus));
    if (!injected) {
      const gfr_ref::DescEntry* desc = env.ref.find(flow->read_addr);
      if ((desc != nullptr && may_be_ended(env, *desc)) || may_have_expired(env, *flow)) set |= class_bit(CLASS_LATE);
    }

    // A well-formed copy counted late takes its bytes off the quarantine, which may then end early
    if (!injected && (set & class_bit(CLASS_LATE)) && late_credit(env, packet_, *flow) > 0) {
      active_flow_->may_free = true;
    }
  } else if (packet_.late) {
    set = class_bit(CLASS_LATE);
  } else {
    set = class_bit(taken_class(packet_));
    if (maybe || may_have_expired(env, *flow)) set |= class_bit(CLASS_LATE);
  }

  // A well-formed copy that raced a reset or an abort may have ended the quarantine ahead of it
  if (packet_.bogus == BOGUS_NONE && flow != nullptr && flow->may_free && (set & class_bit(CLASS_LATE))) {
    set |= class_bit(CLASS_UNEXPECTED);
  }
  env.ledger.add(func, set);
  if (env.port_log_ != nullptr) {
    const int shown = func == CplLedger::NO_FUNC ? -1 : static_cast<int>(func);
    std::fprintf(env.port_log_, "%llu class tag %u read 0x%llx func %d header %llu: %s\n",
                 static_cast<unsigned long long>(env.cycle), packet_.tag,
                 static_cast<unsigned long long>(flow == nullptr ? 0 : flow->read_addr), shown,
                 static_cast<unsigned long long>(start_cycle_), class_set_name(set).c_str());
  }
}

// Whether the issue's deadline may have passed before the completion's header came, so the tag
// may already be quarantined although its reissue has not yet reached the port
bool Completer::may_have_expired(Env& env, const Flow& flow) const {
  const IssueRecord* record = env.expiry.latest(flow.read_addr);
  if (record == nullptr || record->issue != flow.issue) return false;
  return start_cycle_ >= env.expiry.expiry_low(*record, env.cycle);
}

// Count a discarded copy for a tag that is not known to be quarantined. A copy for a read that a
// reset or an abort may already have ended counts as its kind or as late, and if it is well
// formed it may take bytes off the tag's count, which can then run out ahead of the read's own
// completions.
void Completer::count_copy(Env& env, uint32_t credit) {
  const unsigned kind = packet_.bogus;
  Flow* flow = active_flow_;
  if (kind == BOGUS_UNEXPECTED || flow == nullptr) {
    stats.bogus[kind]++;
    return;
  }
  const gfr_ref::DescEntry* desc = env.ref.find(flow->read_addr);
  const bool racing = desc != nullptr && may_be_ended(env, *desc);
  if (!racing) {
    stats.bogus[kind]++;
    return;
  }
  stats.bogus_maybe[kind]++;
  if (credit > 0) flow->may_free = true;
}

//
// Consumer
//

void Consumer::reset() {
  window.resize(TDEST_STREAMS, 64);
  granted_.assign(TDEST_STREAMS, 0);
  received_.assign(TDEST_STREAMS, 0);
  owed_.assign(TDEST_STREAMS, 0);
  for (unsigned s = 0; s < CFG.streams; ++s) owed_[s] = window[s];
  hold.assign(TDEST_STREAMS, false);
  gifts_.clear();
  next_ = 0;
}

void Consumer::drive(Env& env) {
  Vgfr_top& top = *env.top;
  ready_ = !env.in_reset() && env.uniform() < ready_prob;
  top.m_axis_tready = ready_;
  top.credit_valid = 0;
  if (env.in_reset() || !env.init_seen) {
    unsigned stream = 0;
    unsigned count = 0;
    if (!early || !early(stream, count)) return;
    top.credit_valid = 1;
    top.credit_stream = stream;
    top.credit_count = count;

    // Initialization has ended in the cycle in which cpl_ready rises, so that return counts
    if (!env.in_reset() && top.cpl_ready) {
      owed_[stream] -= std::min<uint64_t>(owed_[stream], count);
      granted_[stream] += count;
    }
    return;
  }

  // Credits given by the test go first, whatever the hold
  if (!gifts_.empty()) {
    const unsigned stream = gifts_.front().first;
    const unsigned count = gifts_.front().second;
    gifts_.pop_front();
    top.credit_valid = 1;
    top.credit_stream = stream;
    top.credit_count = count;
    owed_[stream] -= std::min<uint64_t>(owed_[stream], count);
    granted_[stream] += count;
    return;
  }
  if (stall) return;
  for (unsigned i = 0; i < CFG.streams; ++i) {
    const unsigned stream = (next_ + i) % CFG.streams;
    if (owed_[stream] == 0 || hold[stream]) continue;
    next_ = (stream + 1) % CFG.streams;
    if (env.uniform() >= return_prob) break;
    const unsigned count = static_cast<unsigned>(std::min<uint64_t>(owed_[stream], std::min(max_chunk, 255u)));
    top.credit_valid = 1;
    top.credit_stream = stream;
    top.credit_count = count;
    owed_[stream] -= count;
    granted_[stream] += count;
    break;
  }
}

void Consumer::on_beat(Env& env, unsigned stream) {
  received_[stream]++;
  owed_[stream]++;
  if (received_[stream] > granted_[stream]) {
    env.error("stream %u received beat %lld with only %lld credits returned", stream,
              static_cast<long long>(received_[stream]), static_cast<long long>(granted_[stream]));
  }
}

//
// Descriptor producer
//

void Producer::reset() {
  pending.resize(TDEST_STREAMS);
  slots_.assign(TDEST_STREAMS, static_cast<int>(CFG.desc_depth));
  holding_ = false;
  holding_loose_ = false;
  loose_returns_.clear();
}

bool Producer::idle() const { return !holding_ && queued() == 0; }

size_t Producer::queued() const {
  size_t total = loose.size();
  for (const auto& queue : pending) total += queue.size();
  return total;
}

void Producer::drive(Env& env) {
  Vgfr_top& top = *env.top;
  if (env.in_reset()) {
    top.s_desc_tvalid = 0;
    holding_ = false;
    return;
  }
  if (!holding_ && env.uniform() < valid_prob) {
    if (!loose.empty()) {
      current_ = loose.front();
      loose.pop_front();
      holding_ = true;
      holding_loose_ = true;
    } else {
      for (unsigned i = 0; i < CFG.streams; ++i) {
        const unsigned stream = (next_ + i) % CFG.streams;
        if (pending[stream].empty() || slots_[stream] <= 0) continue;
        current_ = pending[stream].front();
        pending[stream].pop_front();
        holding_ = true;
        holding_loose_ = false;
        next_ = (stream + 1) % CFG.streams;
        break;
      }
    }
  }
  top.s_desc_tvalid = holding_;
  clear_all(top.s_desc_tdata);
  if (!holding_) return;
  put_bits(top.s_desc_tdata, DESC_ADDR_LSB, 64, current_.addr);
  put_bits(top.s_desc_tdata, DESC_LEN_LSB, 32, current_.length);
  put_bits(top.s_desc_tdata, DESC_STREAM_LSB, 8, current_.stream);
  put_bits(top.s_desc_tdata, DESC_FUNC_LSB, 8, current_.func);
  put_bits(top.s_desc_tdata, DESC_IRQ_LSB, 1, current_.irq_on_done ? 1 : 0);
  put_bits(top.s_desc_tdata, DESC_USER_LSB, 8, current_.user);
  put_bits(top.s_desc_tdata, DESC_GUARD_LSB, 1, current_.guard ? 1 : 0);
  put_bits(top.s_desc_tdata, DESC_GUARD_4K_LSB, 1, current_.guard_4k ? 1 : 0);
}

void Producer::observe(Env& env) {
  Vgfr_top& top = *env.top;

  // Slot return, malformed descriptors first
  if (top.desc_ret_valid) {
    returned++;
    const unsigned stream = top.desc_ret_stream;
    if (env.port_log_ != nullptr) {
      std::fprintf(env.port_log_, "%llu slot return stream %u\n", static_cast<unsigned long long>(env.cycle), stream);
    }
    auto loose_it = loose_returns_.find(stream);
    if (loose_it != loose_returns_.end() && loose_it->second > 0) {
      loose_it->second--;
    } else if (stream >= CFG.streams || slots_[stream] >= static_cast<int>(CFG.desc_depth)) {
      env.error("slot return for stream %u, which has no descriptor queued", stream);
    } else {
      slots_[stream]++;
    }
  }

  if (!holding_) return;
  if (!top.s_desc_tready) {
    if (env.init_seen) {
      env.error("descriptor TREADY low for stream %u with %d slots free", current_.stream,
                current_.stream < TDEST_STREAMS ? slots_[current_.stream] : 0);
    }
    return;
  }
  holding_ = false;
  accepted++;
  if (holding_loose_) {
    loose_returns_[current_.stream & (TDEST_STREAMS - 1)]++;
  } else {
    slots_[current_.stream]--;
  }
  env.progress();
  env.on_descriptor(current_);
}

//
// Register driver
//

void RegDriver::reset() {
  ops_.clear();
  bready_ = false;
  rready_ = false;
}

std::shared_ptr<RegDriver::Op> RegDriver::start(bool write, uint32_t addr, uint32_t data) {
  std::shared_ptr<Op> op(new Op);
  op->write = write;
  op->addr = addr;
  op->data = data;
  ops_.push_back(op);
  return op;
}

void RegDriver::drive(Env& env) {
  Vgfr_top& top = *env.top;
  top.s_axil_awvalid = 0;
  top.s_axil_wvalid = 0;
  top.s_axil_arvalid = 0;
  top.s_axil_wstrb = 0xF;
  bready_ = !env.in_reset() && env.uniform() < ready_prob;
  rready_ = !env.in_reset() && env.uniform() < ready_prob;
  top.s_axil_bready = bready_;
  top.s_axil_rready = rready_;
  if (env.in_reset() || ops_.empty()) return;
  const Op& op = *ops_.front();
  if (op.write) {
    top.s_axil_awvalid = !op.addr_done;
    top.s_axil_awaddr = op.addr;
    top.s_axil_wvalid = !op.data_done;
    top.s_axil_wdata = op.data;
  } else {
    top.s_axil_arvalid = !op.addr_done;
    top.s_axil_araddr = op.addr;
  }
}

void RegDriver::observe(Env& env) {
  Vgfr_top& top = *env.top;
  Op* op = ops_.empty() ? nullptr : ops_.front().get();
  if (top.s_axil_bvalid && bready_) {
    if (op == nullptr || !op->write || !op->addr_done || !op->data_done) {
      env.error("AXI4-Lite write response with no write outstanding");
    } else {
      op->resp = top.s_axil_bresp;
      op->done = true;
      op->done_cycle = env.cycle;
    }
  }
  if (top.s_axil_rvalid && rready_) {
    if (op == nullptr || op->write || !op->addr_done) {
      env.error("AXI4-Lite read data with no read outstanding");
    } else {
      op->resp = top.s_axil_rresp;
      op->data = top.s_axil_rdata;
      op->done = true;
    }
  }
  if (op != nullptr && !op->done) {
    if (op->write) {
      if (top.s_axil_awvalid && top.s_axil_awready) op->addr_done = true;
      if (top.s_axil_wvalid && top.s_axil_wready) op->data_done = true;
      if (op->addr_done && op->data_done && op->accept_cycle == 0) op->accept_cycle = env.cycle;
    } else if (top.s_axil_arvalid && top.s_axil_arready) {
      op->addr_done = true;
    }
  }
  if (op != nullptr && op->done) {
    env.expiry.on_register(op->write, op->addr, op->data, env.cycle);
    ops_.pop_front();
  }
}

}  // namespace tb
