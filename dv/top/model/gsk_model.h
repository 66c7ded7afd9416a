#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "gsk_net.h"

namespace gsk {

constexpr int kNumFeeds = 2;
constexpr int kNumPorts = 2;
// session numbers that the trigger and command fields can carry
constexpr int kNumSessions = 64;
constexpr int kNumGroups = 64;
constexpr int kNumTemplates = 128;
constexpr int kTemplateBytes = 256;
constexpr int kNumSlots = 4;
constexpr int kTriggerFixedBytes = 12;
constexpr int kMaxTrailBytes = 32;

// sizes of the build, the layout sizes of gsk_pkg with GSK_LAYOUT_SIZES
#ifdef GSK_LAYOUT_SIZES
constexpr bool kLayoutSizes = true;
constexpr int kBuiltSessions = 16;
constexpr int kNumEntries = 16;
constexpr int kNumBlocks = 512;
#else
constexpr bool kLayoutSizes = false;
constexpr int kBuiltSessions = 64;
constexpr int kNumEntries = 64;
constexpr int kNumBlocks = 2048;
#endif

// outcome codes of a first copy, as the host sees them
enum class Outcome : uint8_t {
  kSent = 0,
  kMalformed = 1,
  kNoSession = 2,
  kTemplateDisabled = 3,
  kStale = 4,
  kBacklog = 5,
  kClosing = 6,
  kRemoved = 7,
  kOverload = 8,
  kExactFull = 9,
  kPossibleDuplicate = 10,
  kRisk = 11,
};

enum class VerdictReason : uint8_t {
  kGood = 0,
  kFcs = 1,
  kErrorChar = 2,
  kPreamble = 3,
  kTruncated = 4,
  kLong = 5,
  kLength = 6,
  kUdpChecksum = 7,
  kReset = 8,
};

const char* outcome_name(Outcome outcome);

// Of two outcomes that apply to one trigger, the one given: the first of
// OUT_MALFORMED, OUT_REMOVED, OUT_NO_SESSION, OUT_CLOSING, OUT_TPL_DISABLED,
// OUT_RISK and OUT_STALE. Any other outcome stands in only for OUT_SENT.
Outcome first_outcome(Outcome a, Outcome b);

struct GroupConfig {
  bool valid = false;
  uint32_t ip = 0;
  uint16_t udp_port = 0;
  bool feed_enable[kNumFeeds] = {true, true};
};

struct FeedVlanConfig {
  bool tag_required = false;
  bool untagged_ok = true;
  uint16_t vlan_id = 0;
};

struct PortConfig {
  MacAddress local_mac{};
  MacAddress next_hop_mac{};
  uint32_t local_ip = 0;
  bool vlan_enable = false;
  uint8_t vlan_pcp = 0;
  uint16_t vlan_id = 0;
};

struct SlotConfig {
  uint16_t offset = 0;
  uint8_t width = 1;
};

struct TemplateConfig {
  bool enabled = false;
  Bytes payload;
  int slot_count = 0;
  SlotConfig slots[kNumSlots];
};

struct SessionConfig {
  bool installed = false;
  int port = 0;
  uint16_t local_port = 0;
  uint32_t remote_ip = 0;
  uint16_t remote_port = 0;
  uint32_t snd_una = 0;
  uint32_t snd_nxt = 0;
  uint16_t snd_wnd_raw = 0xFFFF;
  uint8_t snd_wscale = 0;
  uint8_t rcv_wscale = 0;
  uint32_t rcv_nxt = 0;
  uint16_t rcv_wnd_raw = 0xFFFF;
  uint16_t mss = 1460;
  uint8_t token_rate = 0;
  uint8_t token_burst = 0;
  uint32_t deadline = 0;
  uint16_t rto_init = 0;
  uint16_t rto_max = 0;
  uint8_t retry_limit = 0;
  uint8_t entry_cap = 0;
  uint16_t block_cap = 0;
};

// retransmit blocks of a segment of len payload bytes
int segment_blocks(int len);

// whether the block refuses an install with these staged settings
bool install_refused(const SessionConfig& session);

struct BlockConfig {
  bool enable = true;
  bool speculation = false;
  bool raw_forward[kNumFeeds] = {false, false};
  bool sent_reports = true;
  bool compact_reports = false;
  bool risk_enable = false;
  bool risk_kill = false;
  FeedVlanConfig feed_vlan[kNumFeeds];
  PortConfig ports[kNumPorts];
  uint8_t ip_ttl = 64;
  GroupConfig groups[kNumGroups];
  TemplateConfig templates[kNumTemplates];
  SessionConfig sessions[kNumSessions];
};

// what the line did to a frame besides its bytes
struct LineFlags {
  bool error_char = false;
  bool truncated = false;
  bool never_ends = false;
  bool bad_preamble = false;
};

struct Trigger {
  uint64_t id = 0;
  uint8_t session_byte = 0;
  uint8_t template_byte = 0;
  uint8_t patch_count = 0;
  uint8_t reserved = 0;
  uint64_t patches[kNumSlots] = {};
  Bytes trail;
};

Bytes encode_trigger(const Trigger& trigger);

// what feed receive makes of one copy
struct CopyClass {
  bool is_trigger = false;
  bool good = false;
  VerdictReason reason = VerdictReason::kGood;
  bool malformed = false;
  Trigger trigger;
};

CopyClass classify_copy(const BlockConfig& config, int feed, const Bytes& frame,
                        const LineFlags& line);

// a copy on a feed, with the pin cycles the driver scheduled for it
struct FeedCopy {
  int feed = 0;
  Bytes frame;
  LineFlags line;
  uint64_t start_cycle = 0;
  uint64_t header_cycle = 0;
  uint64_t fields_cycle = 0;
  uint64_t end_cycle = 0;
  // first cycle the verdict can be known, zero for the frame's end
  uint64_t verdict_cycle = 0;
};

enum class CopyFate : uint8_t {
  kNotTrigger,
  kBad,
  kWinner,
  kDuplicate,
  kSameFeedDrop,
  kLoser,
};

const char* fate_name(CopyFate fate);

// start character, preamble and SFD ahead of frame byte 0 on the feed pins
constexpr uint64_t kFeedLeadBytes = 8;

// A takeover for another session joins behind a trigger of its new session
// whose byte 11 is at most kTakeoverAhead cycles after the end of the failed
// copy's frame, and ahead of one at kTakeoverBehind or later. Two such
// takeovers keep the order of their ends when kTakeoverApart or more apart.
constexpr uint64_t kTakeoverAhead = 6;
constexpr uint64_t kTakeoverBehind = 13;
constexpr uint64_t kTakeoverApart = 7;

// cycle of the word that ends a copy's frame on the feed pins, or that would
// carry the terminate of its longest allowed frame if it runs on past that
uint64_t frame_end_cycle(const FeedCopy& copy);

struct CopyResult {
  CopyFate fate = CopyFate::kNotTrigger;
  CopyClass copy_class;
  int entry_index = -1;
};

// byte 11 cycles between which a trigger joins its session's queue, equal
// but for a takeover by a copy of another session
struct QueueJoin {
  uint64_t earliest = 0;
  uint64_t latest = 0;
  bool moved = false;
  // cycle that the takeover decision follows, for a moved trigger
  uint64_t anchor = 0;
};

// whether a segment that joined LATER may still leave ahead of one that
// joined EARLIER, which only a takeover for another session allows
bool may_overtake(const QueueJoin& later, const QueueJoin& earlier);

// the final outcome of one dedup entry that commits
struct Commit {
  uint64_t id = 0;
  int session = 0;
  int feed = 0;
  int copy_index = 0;
  Outcome outcome = Outcome::kSent;
  QueueJoin queue;
  uint64_t verdict_cycle = 0;
  uint64_t fields_cycle = 0;
  Bytes payload;
};

// a removal of a session as the pins show it: the write response of the
// command and the first cycle its SEV_REMOVED record was valid on the host
// receive stream (zero while it has not completed)
struct Removal {
  uint64_t response_cycle = 0;
  uint64_t event_cycle = 0;
};

// cycles from the last pin byte of a bad copy until its entry is free
struct DedupTiming {
  uint64_t free_min = 2;
  uint64_t free_max = 16;
};

class DedupModel {
 public:
  explicit DedupModel(const BlockConfig& config) : config_(config) {}

  int add(const FeedCopy& copy);
  void resolve();

  const std::vector<FeedCopy>& copies() const { return copies_; }
  const std::vector<CopyResult>& results() const { return results_; }
  const std::vector<Commit>& commits() const { return commits_; }
  const std::vector<std::string>& stimulus_errors() const {
    return stimulus_errors_;
  }
  size_t count(CopyFate fate) const;
  size_t entries_without_outcome() const { return entries_without_outcome_; }

  DedupTiming timing;
  // first cycle of each new generation, empty when the window outlasts the run
  std::vector<uint64_t> closes;
  // a copy samples the generation this long after its byte 11, one cycle
  // later for a feed B copy whose byte 11 meets that of a feed A copy
  uint64_t sample_delay = 2;
  // how far a commit can trail its copy's verdict, and how well closes are known
  uint64_t close_margin = 1500;
  // outcomes that a session close, a deadline or the risk check decides, by
  // trigger ID, given when they come first in the retire order
  std::map<uint64_t, Outcome> outcome_override;
  // IDs whose good copies within the window are reported with this outcome
  // instead of being dropped, as behind an exact-table overflow mark
  std::map<uint64_t, Outcome> duplicate_report;
  // removals by session, each decides the triggers that reach the head of
  // the session's queue after it takes hold
  std::map<int, Removal> removals;

 private:
  Outcome removal_outcome(uint64_t queued, uint64_t when, int session);
  QueueJoin takeover_join(const FeedCopy& failed, const FeedCopy& standby) const;

  Bytes order_payload(const Trigger& trigger, Outcome& outcome) const;

  const BlockConfig& config_;
  std::vector<FeedCopy> copies_;
  std::vector<CopyResult> results_;
  std::vector<Commit> commits_;
  std::vector<std::string> stimulus_errors_;
  size_t entries_without_outcome_ = 0;
};

Bytes apply_template(const TemplateConfig& tpl, const Trigger& trigger);

// bytes of one block-originated frame on an order port
struct OrderFields {
  int session = 0;
  uint32_t seq = 0;
  uint32_t ack = 0;
  uint16_t window = 0;
  uint8_t flags = kTcpAck | kTcpPsh;
  Bytes payload;
};

Bytes build_order_frame(const BlockConfig& config, const OrderFields& fields);

// session events (sess_evt_kind_e)
enum class SessionEvent : int8_t {
  kNone = -1,
  kSyn = 0,
  kFin = 1,
  kRst = 2,
  kRtoHalt = 3,
  kRemoved = 4,
  kWindowBack = 5,
};

// what the block must do with one segment of a session
struct SegmentAction {
  bool dropped = false;
  bool accepted = false;
  bool trimmed = false;
  bool ack_ahead = false;
  bool out_of_order = false;
  bool duplicate_ack = false;
  bool snd_una_moved = false;
  // a newer update moved the right edge back
  bool window_back = false;
  SessionEvent event = SessionEvent::kNone;
  uint32_t delivered_seq = 0;
  Bytes delivered;
};

class SessionModel {
 public:
  SessionModel() = default;
  explicit SessionModel(const SessionConfig& config);

  SegmentAction receive(const TcpFields& tcp, const Bytes& payload);

  uint32_t snd_una = 0;
  uint32_t snd_nxt = 0;
  uint32_t snd_wnd = 0;
  uint32_t snd_wl1 = 0;
  uint32_t snd_wl2 = 0;
  uint8_t snd_wscale = 0;
  uint32_t rcv_nxt = 0;
  uint32_t rcv_window = 0;
  bool halted = false;
  bool closing = false;
  uint64_t duplicate_acks = 0;
  uint64_t window_back = 0;
};

int find_session(const BlockConfig& config, int port, const Packet& packet);

// longest frame with its FCS that an order port receives as good
constexpr size_t kOrderMaxFrameBytes = 1522;

// whether an order port receives a frame as good, from its FCS check, its
// length with the FCS and what the line did to it
bool order_frame_good(bool fcs_ok, size_t frame_bytes, const LineFlags& line);

// host receive stores and the receive buffer of an order port
constexpr int kEventsAheadOfPriority = 2;
constexpr size_t kRawStoreFrames = 32;
constexpr size_t kRawStoreWords = 512;
constexpr size_t kRxWaitFrames = 16;
constexpr size_t kRxAdmitWords = 642;

// raw records of the given LENGTHs that an empty raw store keeps while the
// host reads nothing
size_t raw_store_kept(const std::vector<size_t>& lengths);

// frames (lengths with the FCS) that an order port's buffer takes while the
// session decisions are held, with held_words already in the buffer; every
// frame that is not taken counts in RST_BUF_FULL
size_t rx_buffer_taken(const std::vector<size_t>& frame_lengths, size_t held_words);

// the same for frames that may be bad, one flag a frame for whether the buffer
// takes it at its start; a bad frame gives its words back at its end
std::vector<bool> rx_buffer_admits(const std::vector<size_t>& frame_lengths,
                                   const std::vector<bool>& good, size_t held_words);

// H3 hashes of the trigger ID, one row per hash bit
constexpr int kBloomHashes = 4;
constexpr int kBloomHashBits = 15;
constexpr int kExactBanks = 2;
constexpr int kExactHashBits = 11;
constexpr uint32_t kHashSeed = 0x6B5E2026;
extern const uint64_t kBloomRows[kBloomHashes][kBloomHashBits];
extern const uint64_t kExactRows[kExactBanks][kExactHashBits];

uint32_t h3_hash(const uint64_t* rows, int bits, uint64_t id);
uint32_t bloom_hash(int partition, uint64_t id);
uint32_t exact_hash(int bank, uint64_t id);

// nonzero vectors d with parity(row & d) = 0 for every row given
std::vector<uint64_t> gf2_null_space(std::vector<uint64_t> rows);

// the Bloom sets and the exact table as the host sees them, one generation
// tag of two bits, live tags the current and the previous one
enum class ExactResult : uint8_t { kNew, kDuplicate, kPossibleDuplicate, kFull };

class DedupTables {
 public:
  bool bloom_hit(uint64_t id) const;
  ExactResult lookup(uint64_t id) const;
  // a commit, false when it found both buckets full and marked them
  bool insert(uint64_t id);
  void close();
  int tag() const { return tag_; }

 private:
  struct Way {
    bool valid = false;
    int tag = 0;
    uint64_t id = 0;
  };
  struct Bucket {
    Way ways[4];
    bool marked = false;
    int mark_tag = 0;
  };
  bool live(int tag) const { return tag == tag_ || tag == ((tag_ + 3) & 3); }
  int free_ways(const Bucket& bucket) const;

  int tag_ = 0;
  std::set<std::pair<int, uint32_t>> bloom_[2];
  std::map<uint32_t, Bucket> banks_[kExactBanks];
};

}  // namespace gsk
