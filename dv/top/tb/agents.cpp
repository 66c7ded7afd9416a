#include "agents.h"

#include <cstdio>

namespace tb {

void AxilMaster::error(uint64_t cycle, const std::string& what) {
  char text[200];
  std::snprintf(text, sizeof text, "register bus cycle %llu: %s",
                static_cast<unsigned long long>(cycle), what.c_str());
  if (errors.size() < 50) errors.push_back(text);
}

int AxilMaster::post_write(uint32_t address, uint32_t data, uint8_t strobe) {
  Pending pending;
  pending.id = next_id_++;
  pending.address = address;
  pending.data = data;
  pending.strobe = strobe;
  pending.address_delay = pick(random_, 0, max_delay);
  pending.data_delay = pick(random_, 0, max_delay);
  writes_.push_back(pending);
  return pending.id;
}

int AxilMaster::post_read(uint32_t address) {
  Pending pending;
  pending.id = next_id_++;
  pending.address = address;
  pending.address_delay = pick(random_, 0, max_delay);
  reads_.push_back(pending);
  return pending.id;
}

bool AxilMaster::idle() const {
  return writes_.empty() && reads_.empty() && write_responses_.empty() &&
         read_responses_.empty();
}

void AxilMaster::reset() {
  writes_.clear();
  reads_.clear();
  write_responses_.clear();
  read_responses_.clear();
  bvalid_seen_ = false;
  rvalid_seen_ = false;
  top_.i_axil_awvalid = 0;
  top_.i_axil_wvalid = 0;
  top_.i_axil_arvalid = 0;
  top_.i_axil_bready = 0;
  top_.i_axil_rready = 0;
}

void AxilMaster::hold() {
  bvalid_seen_ = false;
  rvalid_seen_ = false;
  top_.i_axil_awvalid = 0;
  top_.i_axil_wvalid = 0;
  top_.i_axil_arvalid = 0;
  top_.i_axil_bready = 0;
  top_.i_axil_rready = 0;
}

void AxilMaster::sample(uint64_t cycle) {
  // a response once offered must hold until taken
  if (bvalid_seen_ && (!top_.o_axil_bvalid || top_.o_axil_bresp != last_bresp_)) {
    error(cycle, "write response changed before it was taken");
  }
  if (rvalid_seen_ && (!top_.o_axil_rvalid || top_.o_axil_rdata != last_rdata_ ||
                       top_.o_axil_rresp != last_rresp_)) {
    error(cycle, "read data changed before it was taken");
  }
  bvalid_seen_ = top_.o_axil_bvalid && !top_.i_axil_bready;
  rvalid_seen_ = top_.o_axil_rvalid && !top_.i_axil_rready;
  last_bresp_ = top_.o_axil_bresp;
  last_rdata_ = top_.o_axil_rdata;
  last_rresp_ = top_.o_axil_rresp;

  // write channels
  if (!writes_.empty()) {
    Pending& front = writes_.front();
    if (top_.i_axil_awvalid && top_.o_axil_awready && !front.address_done) {
      front.address_done = true;
      address_cycles[front.id] = cycle;
    }
    if (top_.i_axil_wvalid && top_.o_axil_wready) front.data_done = true;
    if (front.address_done && front.data_done) {
      complete_cycles[front.id] = cycle;
      issued_[front.id] = front;
      write_responses_.push_back(front.id);
      writes_.pop_front();
    }
  }
  if (top_.o_axil_bvalid && top_.i_axil_bready) {
    if (write_responses_.empty()) {
      error(cycle, "write response with no write outstanding");
    } else {
      int id = write_responses_.front();
      write_responses_.pop_front();
      AxilResult& result = results_[id];
      result.write = true;
      result.address = issued_[id].address;
      result.data = issued_[id].data;
      result.response = top_.o_axil_bresp;
      result.cycle = cycle;
      issued_.erase(id);
    }
  }

  // read channels
  if (!reads_.empty() && top_.i_axil_arvalid && top_.o_axil_arready) {
    address_cycles[reads_.front().id] = cycle;
    issued_[reads_.front().id] = reads_.front();
    read_responses_.push_back(reads_.front().id);
    reads_.pop_front();
  }
  if (top_.o_axil_rvalid && top_.i_axil_rready) {
    if (read_responses_.empty()) {
      error(cycle, "read data with no read outstanding");
    } else {
      int id = read_responses_.front();
      read_responses_.pop_front();
      AxilResult& result = results_[id];
      result.address = issued_[id].address;
      result.data = top_.o_axil_rdata;
      result.response = top_.o_axil_rresp;
      result.cycle = cycle;
      issued_.erase(id);
    }
  }
}

void AxilMaster::drive(uint64_t) {
  top_.i_axil_awvalid = 0;
  top_.i_axil_wvalid = 0;
  top_.i_axil_arvalid = 0;
  if (!writes_.empty()) {
    Pending& front = writes_.front();
    if (front.address_delay > 0) {
      front.address_delay--;
    } else if (!front.address_done) {
      top_.i_axil_awvalid = 1;
      top_.i_axil_awaddr = front.address;
    }
    if (front.data_delay > 0) {
      front.data_delay--;
    } else if (!front.data_done) {
      top_.i_axil_wvalid = 1;
      top_.i_axil_wdata = front.data;
      top_.i_axil_wstrb = front.strobe;
    }
  }
  if (!reads_.empty()) {
    Pending& front = reads_.front();
    if (front.address_delay > 0) {
      front.address_delay--;
    } else {
      top_.i_axil_arvalid = 1;
      top_.i_axil_araddr = front.address;
    }
  }
  top_.i_axil_bready = chance(random_, ready_probability);
  top_.i_axil_rready = chance(random_, ready_probability);
}

void HostRxSink::sample(uint64_t cycle) {
  bool valid = top_.o_hrx_tvalid;
  if (held_ && (!valid || top_.o_hrx_tdata != held_data_ ||
                top_.o_hrx_tkeep != held_keep_ || top_.o_hrx_tlast != held_last_)) {
    if (errors.size() < 50) {
      errors.push_back("host receive stream changed a beat before it was taken at cycle " +
                       std::to_string(cycle));
    }
  }
  held_ = valid && !top_.i_hrx_tready;
  held_data_ = top_.o_hrx_tdata;
  held_keep_ = top_.o_hrx_tkeep;
  held_last_ = top_.o_hrx_tlast;
  if (!valid || !top_.i_hrx_tready) return;

  beats++;
  uint8_t keep = top_.o_hrx_tkeep;
  bool contiguous = keep == 0x1 || keep == 0x3 || keep == 0x7 || keep == 0xF;
  if ((!top_.o_hrx_tlast && keep != 0xF) || !contiguous) {
    if (errors.size() < 50) {
      errors.push_back("host receive stream byte enables " + std::to_string(keep) + " at cycle " +
                       std::to_string(cycle));
    }
  }
  if (current_.bytes.empty()) current_.first_cycle = cycle;
  for (int lane = 0; lane < 4; lane++) {
    if ((top_.o_hrx_tkeep >> lane) & 1) {
      current_.bytes.push_back(static_cast<uint8_t>(top_.o_hrx_tdata >> (8 * lane)));
    }
  }
  if (top_.o_hrx_tlast) {
    current_.last_cycle = cycle;
    records.push_back(current_);
    current_ = StreamRecord{};
  }
}

void HostRxSink::drive(uint64_t) {
  top_.i_hrx_tready = !stalled && chance(random_, ready_probability);
}

void HostTxSource::reset() {
  queue_.clear();
  keeps_.clear();
  restart();
}

// a record cut by reset is sent again from its first word
void HostTxSource::restart() {
  offset_ = 0;
  valid_ = false;
  top_.i_htx_tvalid = 0;
}

void HostTxSource::sample(uint64_t cycle) {
  if (!valid_ || !top_.o_htx_tready) return;
  offset_ += 4;
  valid_ = false;
  if (offset_ >= queue_.front().size()) {
    queue_.pop_front();
    keeps_.pop_front();
    offset_ = 0;
    accepted_records++;
    accept_cycles.push_back(cycle);
  }
}

void HostTxSource::drive(uint64_t) {
  if (!valid_ && !queue_.empty() && chance(random_, valid_probability)) {
    valid_ = true;
  }
  top_.i_htx_tvalid = valid_;
  if (!valid_) return;
  const std::vector<uint8_t>& record = queue_.front();
  uint32_t data = 0;
  uint8_t keep = 0;
  for (int lane = 0; lane < 4 && offset_ + lane < record.size(); lane++) {
    data |= static_cast<uint32_t>(record[offset_ + lane]) << (8 * lane);
    keep |= 1 << lane;
  }
  if (keeps_.front().first == static_cast<int>(offset_ / 4)) keep = keeps_.front().second;
  top_.i_htx_tdata = data;
  top_.i_htx_tkeep = keep;
  top_.i_htx_tlast = offset_ + 4 >= record.size();
}

}  // namespace tb
