module gsk_host_if_regs
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_req_valid,
    output logic               o_req_ready,
    input  logic               i_req_write,
    input  logic [AXIL_AW-1:2] i_req_addr,
    input  logic [       31:0] i_req_wdata,
    input  logic [        3:0] i_req_strb,
    output logic               o_rsp_valid,
    output logic               o_rsp_write,
    output logic [        1:0] o_rsp_resp,
    output logic [       31:0] o_rsp_rdata,

    input  logic           i_init_done,
    input  gen_tag_t       i_gen_tag,
    input  logic     [7:0] i_irq_events,
    output logic           o_irq,

    output cfg_t                    o_cfg,
    output group_t [NUM_GROUPS-1:0] o_groups,

    output logic        o_ns_load,
    output ts_t         o_ns_load_value,
    output logic [31:0] o_ns_inc,
    input  ts_t         i_ns_time,

    output logic           o_sess_cmd_valid,
    output sess_cmd_t      o_sess_cmd,
    input  logic           i_evt_taken,
    input  sess_t          i_evt_session,
    input  sess_evt_kind_e i_evt_kind,

    output logic [NUM_SESSIONS-1:0]       o_sess_active,
    output logic [NUM_SESSIONS-1:0]       o_sess_installed,
    output logic [NUM_SESSIONS-1:0]       o_sess_port,
    output logic [NUM_SESSIONS-1:0][15:0] o_sess_mss,

    output logic     o_tpl_cfg_valid,
    output cfg_req_t o_tpl_cfg_req,
    input  logic     i_tpl_cfg_done,
    input  cfg_rsp_t i_tpl_cfg_rsp,

    output logic     o_risk_cfg_valid,
    output cfg_req_t o_risk_cfg_req,
    input  logic     i_risk_cfg_done,
    input  cfg_rsp_t i_risk_cfg_rsp,

    output logic                           o_sess_rd_valid,
    output sess_t                          o_sess_rd_session,
    input  sess_state_t                    i_sess_rd_state,
    input  seq_t        [NUM_SESSIONS-1:0] i_rcv_nxt,

    output logic [ 3:0] o_stat_block,
    output logic [ 4:0] o_stat_index,
    input  logic        i_stat_hit,
    output logic        o_stat_rd_valid,
    input  logic        i_stat_valid,
    input  logic [31:0] i_stat_data
);

  localparam logic [31:0] ID_VALUE = 32'h4753_4B54;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] CAPS_VALUE = {8'd0, 8'(NUM_TEMPLATES), 8'(NUM_GROUPS), 8'(NUM_SESSIONS)};

  localparam int IRQ_INIT_DONE = 0;
  localparam int IRQ_CMD_DONE = 1;
  localparam int IRQ_SESSION_EVENT = 2;
  localparam int IRQ_ERROR_LOW = 3;

  // plain read-write registers, one table row each
  localparam int RW_CTRL = 0;
  localparam int RW_IRQ_MASK = 1;
  localparam int RW_IP_TTL = 2;
  localparam int RW_GEN_PERIOD = 3;
  localparam int RW_ENTRY_RESERVE = 4;
  localparam int RW_NS_LO = 5;
  localparam int RW_NS_INC = 6;
  localparam int RW_FEED_VLAN = 7;
  localparam int RW_PORT = RW_FEED_VLAN + NUM_FEEDS;
  localparam int PORT_REGS = 9;
  localparam int RW_STAGE = RW_PORT + NUM_PORTS * PORT_REGS;
  localparam int STAGE_REGS = 12;
  localparam int NUM_RW = RW_STAGE + STAGE_REGS;

  localparam int P_LOCAL_MAC_LO = 0;
  localparam int P_LOCAL_MAC_HI = 1;
  localparam int P_LOCAL_IP = 2;
  localparam int P_NEXT_HOP_MAC_LO = 3;
  localparam int P_NEXT_HOP_MAC_HI = 4;
  localparam int P_PORT_VLAN = 5;
  localparam int P_PORT_ENTRY_CAP = 6;
  localparam int P_QUANTUM_0 = 7;
  localparam int P_QUANTUM_1 = 8;

  localparam int S_PORTS = RW_STAGE + 0;
  localparam int S_REMOTE_IP = RW_STAGE + 1;
  localparam int S_SND_UNA = RW_STAGE + 2;
  localparam int S_SND_NXT = RW_STAGE + 3;
  localparam int S_SND_WND = RW_STAGE + 4;
  localparam int S_RCV_NXT = RW_STAGE + 5;
  localparam int S_RCV_WND = RW_STAGE + 6;
  localparam int S_MSS = RW_STAGE + 7;
  localparam int S_TOKEN = RW_STAGE + 8;
  localparam int S_DEADLINE = RW_STAGE + 9;
  localparam int S_RTO = RW_STAGE + 10;
  localparam int S_LIMITS = RW_STAGE + 11;

  typedef struct packed {
    logic [AXIL_AW-1:0] addr;
    logic [31:0]        reset;
    logic [31:0]        mask;
  } rw_def_t;

  function automatic rw_def_t rw_def(input int row);
    int unsigned port;
    int unsigned index;
    logic [AXIL_AW-1:0] offset;
    rw_def_t def;
    def = '0;
    if (row < RW_FEED_VLAN) begin
      case (row)
        RW_CTRL:          def = '{18'h00010, 32'h0000_0030, 32'h0000_00ff};
        RW_IRQ_MASK:      def = '{18'h0001c, 32'h0000_00ff, 32'h0000_00ff};
        RW_IP_TTL:        def = '{18'h00020, 32'h0000_0040, 32'h0000_00ff};
        RW_GEN_PERIOD:    def = '{18'h00024, 32'h12a0_5f20, 32'hffff_ffff};
        RW_ENTRY_RESERVE: def = '{18'h00028, 32'h0000_0004, 32'h0000_003f};
        RW_NS_LO:         def = '{18'h00030, 32'h0000_0000, 32'hffff_ffff};
        default:          def = '{18'h00038, 32'h3333_3333, 32'hffff_ffff};
      endcase
    end else if (row < RW_PORT) begin
      offset = AXIL_AW'(16 * unsigned'(row - RW_FEED_VLAN));
      def = '{18'h00100 + offset, 32'h0000_1000, 32'h0000_3fff};
    end else if (row < RW_STAGE) begin
      port = unsigned'(row - RW_PORT) / PORT_REGS;
      index = unsigned'(row - RW_PORT) % PORT_REGS;
      def.addr = 18'h00180 + 18'(64 * port + 4 * index);
      case (int'(index))
        P_LOCAL_MAC_HI, P_NEXT_HOP_MAC_HI, P_PORT_VLAN: def.mask = 32'h0000_ffff;
        P_PORT_ENTRY_CAP: begin
          def.mask  = 32'h0000_007f;
          def.reset = 32'h0000_0040;
        end
        P_QUANTUM_0, P_QUANTUM_1: begin
          def.mask  = 32'h0fff_0fff;
          def.reset = 32'h0600_0600;
        end
        default: def.mask = 32'hffff_ffff;
      endcase
    end else begin
      index = unsigned'(row - RW_STAGE);
      def.addr = 18'h02010 + 18'(4 * index);
      case (row)
        S_SND_WND, S_RCV_WND: def.mask = 32'h000f_ffff;
        S_MSS:                def.mask = 32'h0001_ffff;
        S_TOKEN:              def.mask = 32'h0000_ffff;
        S_DEADLINE:           def.mask = 32'h00ff_ffff;
        S_LIMITS:             def.mask = 32'h0fff_7f0f;
        default:              def.mask = 32'hffff_ffff;
      endcase
    end
    return def;
  endfunction

  typedef rw_def_t [NUM_RW-1:0] rw_table_t;

  function automatic rw_table_t rw_table();
    rw_table_t table_rows;
    for (int row = 0; row < NUM_RW; row++) begin
      table_rows[row] = rw_def(row);
    end
    return table_rows;
  endfunction

  localparam rw_table_t RW_DEFS = rw_table();

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_EXEC,
    ENG_TPL,
    ENG_SRD_REQ,
    ENG_SRD_DATA,
    ENG_STAT,
    ENG_RISK
  } eng_state_e;

  // request
  eng_state_e                          state_r;
  logic                                write_r;
  logic       [     AXIL_AW-1:0]       addr_r;
  logic       [            31:0]       wdata_r;
  logic       [             3:0]       strb_r;
  logic       [            31:0]       byte_mask;

  // registers
  logic       [      NUM_RW-1:0][31:0] rw_r;
  logic       [            31:0]       ns_hi_hold_r;
  logic       [             7:0]       irq_status_r;
  logic                                irq_r;
  logic                                init_done_r;
  logic       [             9:0]       last_cmd_r;
  logic                                busy_r;
  sess_t                               busy_session_r;
  logic       [  NUM_GROUPS-1:0][31:0] group_ip_r;
  logic       [  NUM_GROUPS-1:0][17:0] group_port_r;
  logic       [NUM_SESSIONS-1:0]       installed_r;
  logic       [NUM_SESSIONS-1:0]       active_r;
  logic       [NUM_SESSIONS-1:0]       port_r;
  logic       [NUM_SESSIONS-1:0][15:0] mss_r;
  logic                                ns_load_r;
  logic                                sess_cmd_valid_r;
  sess_cmd_t                           sess_cmd_r;

  // response
  logic                                rsp_valid_r;
  logic       [             1:0]       rsp_resp_r;
  logic       [            31:0]       rsp_rdata_r;

  // template access
  cfg_req_t                            tpl_req_r;
  logic                                tpl_merge_r;

  // risk window
  logic                                risk_start;
  logic                                risk_done;
  logic       [             1:0]       risk_resp;
  logic       [            31:0]       risk_rdata;

  // decode of the latched request
  logic       [      NUM_RW-1:0]       rw_hit;
  logic                                rw_any;
  logic       [            31:0]       rw_rdata;
  logic       [            31:0]       rw_mask;
  logic       [            31:0]       rw_merged;
  logic                                quantum_hit;
  logic                                rw_refused;
  logic                                is_global;
  logic                                is_counter;
  logic                                is_group;
  logic                                is_sess_cmd;
  logic                                is_readback;
  logic                                is_tpl_bytes;
  logic                                is_tpl_desc;
  logic                                is_tpl_ctrl;
  logic                                is_risk;
  logic       [            15:0]       tpl_addr;
  logic       [     GROUP_W-1:0]       group;
  sess_t                               rd_session;
  logic       [             8:0]       status;

  // session command
  sess_cfg_t                           stage_cfg;
  logic       [             6:0]       entry_cap_field;
  logic       [            11:0]       block_cap_field;
  logic       [            10:0]       mss_blocks_r;
  sess_op_e                            cmd_op;
  logic       [             5:0]       cmd_session_field;
  sess_t                               cmd_session;
  logic                                install_ok;
  logic                                cmd_ok;
  logic                                cmd_accept;

  logic       [             7:0]       irq_set;
  logic       [             7:0]       irq_clear;

  assign o_req_ready = state_r == ENG_IDLE;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{strb_r[lane]}};
    end
  end

  // address decode
  always_comb begin
    rw_hit   = '0;
    rw_rdata = '0;
    rw_mask  = '0;
    for (int row = 0; row < NUM_RW; row++) begin
      if (addr_r[AXIL_AW-1:2] == RW_DEFS[row].addr[AXIL_AW-1:2]) begin
        rw_hit[row] = 1'b1;
        rw_rdata = rw_r[row];
        rw_mask = RW_DEFS[row].mask;
      end
    end
  end

  assign rw_any = |rw_hit;

  // a quantum of zero would starve its class, so the write is refused
  always_comb begin
    quantum_hit = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      quantum_hit = quantum_hit || rw_hit[RW_PORT+PORT_REGS*p+P_QUANTUM_0] ||
          rw_hit[RW_PORT+PORT_REGS*p+P_QUANTUM_1];
    end
  end

  assign rw_merged = ((rw_rdata & ~byte_mask) | (wdata_r & byte_mask)) & rw_mask;
  assign rw_refused = quantum_hit && (rw_merged[11:0] == '0 || rw_merged[27:16] == '0);
  assign is_global = addr_r[AXIL_AW-1:6] == '0;
  assign is_counter = addr_r >= 18'h00400 && addr_r < 18'h00c00;
  assign is_group = addr_r[AXIL_AW-1:9] == 9'h008;
  assign is_sess_cmd = addr_r[AXIL_AW-1:2] == 16'h0800;
  assign is_readback = addr_r[AXIL_AW-1:11] == 7'h06;
  assign is_tpl_bytes = addr_r[AXIL_AW-1:15] == 3'b010;
  assign is_tpl_desc = addr_r[AXIL_AW-1:11] == 7'h30;
  assign is_tpl_ctrl = is_tpl_desc && addr_r[3:2] == 2'd3;
  assign is_risk = addr_r[AXIL_AW-1:11] == 7'h08;
  assign tpl_addr = is_tpl_desc ? {5'b10000, addr_r[10:2], 2'b00} : {1'b0, addr_r[14:2], 2'b00};
  assign group = addr_r[3+:GROUP_W];
  assign rd_session = addr_r[5+:SESS_W];

  assign o_stat_block = 4'((addr_r - 18'h00400) >> 7);
  assign o_stat_index = addr_r[6:2];
  assign o_stat_rd_valid = state_r == ENG_EXEC && is_counter && !write_r && i_stat_hit;

  assign status = {|irq_status_r[7:IRQ_ERROR_LOW], 4'd0, i_gen_tag, busy_r, init_done_r};

  // staging registers as the broadcast sees them
  always_comb begin
    stage_cfg = '0;
    stage_cfg.port = rw_r[S_MSS][16];
    stage_cfg.local_port = rw_r[S_PORTS][15:0];
    stage_cfg.remote_ip = rw_r[S_REMOTE_IP];
    stage_cfg.remote_port = rw_r[S_PORTS][31:16];
    stage_cfg.snd_una = rw_r[S_SND_UNA];
    stage_cfg.snd_nxt = rw_r[S_SND_NXT];
    stage_cfg.snd_wnd_raw = rw_r[S_SND_WND][15:0];
    stage_cfg.snd_wscale = rw_r[S_SND_WND][19:16];
    stage_cfg.rcv_wscale = rw_r[S_RCV_WND][19:16];
    stage_cfg.rcv_nxt = rw_r[S_RCV_NXT];
    stage_cfg.rcv_wnd_raw = rw_r[S_RCV_WND][15:0];
    stage_cfg.mss = rw_r[S_MSS][15:0];
    stage_cfg.token_rate = rw_r[S_TOKEN][7:0];
    stage_cfg.token_burst = rw_r[S_TOKEN][15:8];
    stage_cfg.deadline = rw_r[S_DEADLINE][CYC_W-1:0];
    stage_cfg.rto_init = rw_r[S_RTO][15:0];
    stage_cfg.rto_max = rw_r[S_RTO][31:16];
    stage_cfg.retry_limit = rw_r[S_LIMITS][3:0];
    stage_cfg.entry_cap = entry_cap_field[ENTRY_W:0];
    stage_cfg.block_cap = block_cnt_t'(block_cap_field);
  end

  // the limits are checked on the whole fields, only an accepted value is cut
  assign entry_cap_field = rw_r[S_LIMITS][14:8];
  assign block_cap_field = rw_r[S_LIMITS][27:16];

  // Blocks of the session's largest segment. The count is registered because
  // a command comes at least two cycles after the write of S_MSS.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mss_blocks_r <= '0;
    end else begin
      mss_blocks_r <= segment_blocks(rw_r[S_MSS][15:0]);
    end
  end

  assign install_ok = stage_cfg.snd_wscale <= 4'(WSCALE_MAX) &&
      stage_cfg.rcv_wscale <= 4'(WSCALE_MAX) &&
      stage_cfg.mss >= 16'(MSS_MIN) && stage_cfg.mss <= 16'(MSS_MAX) &&
      stage_cfg.token_burst != '0 &&
      stage_cfg.rto_init != '0 && stage_cfg.rto_init <= stage_cfg.rto_max &&
      stage_cfg.retry_limit != '0 &&
      entry_cap_field != '0 && entry_cap_field <= 7'(ENTRY_CAP_MAX) &&
      block_cap_field != '0 && block_cap_field <= 12'(BLOCK_CAP_MAX) &&
      block_cap_field >= 12'(mss_blocks_r);

  assign cmd_op = sess_op_e'(wdata_r[9:8]);
  assign cmd_session_field = wdata_r[5:0];
  assign cmd_session = sess_t'(cmd_session_field);

  // a build with fewer sessions refuses a command for one it does not have
  always_comb begin
    cmd_ok = strb_r == 4'hf && init_done_r && !busy_r && 7'(cmd_session_field) < 7'(NUM_SESSIONS);
    case (wdata_r[9:8])
      2'd0: cmd_ok = cmd_ok && !installed_r[cmd_session] && install_ok;
      2'd1: cmd_ok = cmd_ok && installed_r[cmd_session];
      default: cmd_ok = 1'b0;
    endcase
  end

  assign cmd_accept = state_r == ENG_EXEC && write_r && is_sess_cmd && cmd_ok;

  // engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ENG_IDLE;
      rsp_valid_r <= 1'b0;
      rsp_resp_r  <= RESP_OKAY;
      rsp_rdata_r <= '0;
      tpl_merge_r <= 1'b0;
      write_r     <= 1'b0;
      ns_load_r   <= 1'b0;
    end else begin
      rsp_valid_r <= 1'b0;
      ns_load_r   <= rsp_valid_r && write_r && addr_r[AXIL_AW-1:2] == 16'h000d &&
          rsp_resp_r == RESP_OKAY;
      case (state_r)
        ENG_IDLE: begin
          if (i_req_valid) begin
            state_r <= ENG_EXEC;
            write_r <= i_req_write;
          end
        end

        ENG_EXEC: begin
          state_r     <= ENG_IDLE;
          rsp_valid_r <= 1'b1;
          rsp_resp_r  <= RESP_OKAY;
          rsp_rdata_r <= '0;
          if (is_tpl_bytes || is_tpl_desc) begin
            if (write_r && is_tpl_ctrl && (strb_r != 4'hf || !init_done_r || busy_r)) begin
              rsp_resp_r <= RESP_SLVERR;
            end else begin
              state_r     <= ENG_TPL;
              rsp_valid_r <= 1'b0;
              tpl_merge_r <= write_r && strb_r != 4'hf;
            end
          end else if (is_risk) begin
            state_r     <= ENG_RISK;
            rsp_valid_r <= 1'b0;
          end else if (is_readback) begin
            if (write_r) begin
              rsp_resp_r <= RESP_SLVERR;
            end else begin
              state_r     <= ENG_SRD_REQ;
              rsp_valid_r <= 1'b0;
            end
          end else if (is_sess_cmd) begin
            if (write_r) begin
              rsp_resp_r <= cmd_ok ? RESP_OKAY : RESP_SLVERR;
            end else begin
              rsp_rdata_r <= {22'd0, last_cmd_r};
            end
          end else if (is_counter) begin
            if (!i_stat_hit) begin
              rsp_resp_r <= RESP_DECERR;
            end else if (write_r) begin
              rsp_resp_r <= RESP_SLVERR;
            end else begin
              state_r     <= ENG_STAT;
              rsp_valid_r <= 1'b0;
            end
          end else if (is_group) begin
            if (!write_r) begin
              rsp_rdata_r <= addr_r[2] ? 32'(group_port_r[group]) : group_ip_r[group];
            end
          end else if (rw_any) begin
            if (write_r && rw_refused) begin
              rsp_resp_r <= RESP_SLVERR;
            end else if (!write_r) begin
              rsp_rdata_r <= rw_hit[RW_NS_LO] ? i_ns_time[31:0] : rw_rdata;
            end
          end else if (is_global) begin
            case (addr_r[5:2])
              4'h0: rsp_rdata_r <= write_r ? '0 : ID_VALUE;
              4'h1: rsp_rdata_r <= write_r ? '0 : VERSION_VALUE;
              4'h2: rsp_rdata_r <= write_r ? '0 : CAPS_VALUE;
              4'h5: rsp_rdata_r <= write_r ? '0 : 32'(status);
              4'h6: rsp_rdata_r <= write_r ? '0 : 32'(irq_status_r);
              4'hd: rsp_rdata_r <= write_r ? '0 : ns_hi_hold_r;
              default: rsp_resp_r <= RESP_DECERR;
            endcase
            if (write_r && addr_r[5:2] inside {4'h0, 4'h1, 4'h2, 4'h5}) begin
              rsp_resp_r <= RESP_SLVERR;
            end
          end else begin
            rsp_resp_r <= RESP_DECERR;
          end
        end

        ENG_TPL: begin
          if (i_tpl_cfg_done) begin
            if (tpl_merge_r && !i_tpl_cfg_rsp.err) begin
              tpl_merge_r <= 1'b0;
            end else begin
              state_r     <= ENG_IDLE;
              rsp_valid_r <= 1'b1;
              rsp_resp_r  <= i_tpl_cfg_rsp.err ? RESP_SLVERR : RESP_OKAY;
              rsp_rdata_r <= (write_r || i_tpl_cfg_rsp.err) ? '0 : i_tpl_cfg_rsp.rdata;
              tpl_merge_r <= 1'b0;
            end
          end
        end

        ENG_SRD_REQ: begin
          state_r <= ENG_SRD_DATA;
        end

        ENG_RISK: begin
          if (risk_done) begin
            state_r     <= ENG_IDLE;
            rsp_valid_r <= 1'b1;
            rsp_resp_r  <= risk_resp;
            rsp_rdata_r <= risk_rdata;
          end
        end

        ENG_STAT: begin
          if (i_stat_valid) begin
            state_r     <= ENG_IDLE;
            rsp_valid_r <= 1'b1;
            rsp_rdata_r <= i_stat_data;
          end
        end

        default: begin
          state_r     <= ENG_IDLE;
          rsp_valid_r <= 1'b1;
          rsp_resp_r  <= RESP_OKAY;
          case (addr_r[4:2])
            3'd0: rsp_rdata_r <= {31'd0, i_sess_rd_state.installed};
            3'd1: rsp_rdata_r <= i_sess_rd_state.snd_una;
            3'd2: rsp_rdata_r <= i_sess_rd_state.snd_nxt;
            3'd3: rsp_rdata_r <= i_sess_rd_state.snd_wnd;
            3'd4: rsp_rdata_r <= i_sess_rd_state.snd_wl1;
            3'd5: rsp_rdata_r <= i_sess_rd_state.snd_wl2;
            3'd6: rsp_rdata_r <= i_sess_rd_state.ack_sent;
            default: rsp_rdata_r <= i_rcv_nxt[rd_session];
          endcase
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ENG_IDLE && i_req_valid) begin
      addr_r  <= {i_req_addr, 2'b00};
      wdata_r <= i_req_wdata;
      strb_r  <= i_req_strb;
    end
  end

  // template window, a partial write is a read, merge and write
  always_ff @(posedge i_clk) begin
    if (state_r == ENG_EXEC) begin
      tpl_req_r.write <= write_r && strb_r == 4'hf;
      tpl_req_r.addr  <= tpl_addr;
      tpl_req_r.wdata <= wdata_r;
    end else if (state_r == ENG_TPL && i_tpl_cfg_done && tpl_merge_r) begin
      tpl_req_r.write <= 1'b1;
      tpl_req_r.wdata <= (i_tpl_cfg_rsp.rdata & ~byte_mask) | (wdata_r & byte_mask);
    end
  end

  assign o_tpl_cfg_valid = state_r == ENG_TPL;
  assign o_tpl_cfg_req = tpl_req_r;

  assign risk_start = state_r == ENG_EXEC && is_risk;

  gsk_host_if_risk u_risk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (risk_start),
      .i_write         (write_r),
      .i_addr          (addr_r[RISK_ADDR_W-1:2]),
      .i_wdata         (wdata_r),
      .i_strb          (strb_r),
      .i_sess_installed(installed_r),
      .o_done          (risk_done),
      .o_resp          (risk_resp),
      .o_rdata         (risk_rdata),
      .o_cfg_valid     (o_risk_cfg_valid),
      .o_cfg_req       (o_risk_cfg_req),
      .i_cfg_done      (i_risk_cfg_done),
      .i_cfg_rsp       (i_risk_cfg_rsp)
  );

  // session readback
  assign o_sess_rd_valid   = state_r == ENG_SRD_REQ;
  assign o_sess_rd_session = rd_session;

  // plain register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int row = 0; row < NUM_RW; row++) begin
        rw_r[row] <= RW_DEFS[row].reset;
      end
      ns_hi_hold_r <= '0;
      group_ip_r   <= '0;
      group_port_r <= '0;
    end else if (state_r == ENG_EXEC) begin
      if (write_r && rw_any && !rw_refused) begin
        for (int row = 0; row < NUM_RW; row++) begin
          if (rw_hit[row]) begin
            rw_r[row] <= rw_merged;
          end
        end
      end
      if (write_r && is_group && addr_r[2]) begin
        group_port_r[group] <= 18'((32'(group_port_r[group]) & ~byte_mask) | (wdata_r & byte_mask));
      end
      if (write_r && is_group && !addr_r[2]) begin
        group_ip_r[group] <= (group_ip_r[group] & ~byte_mask) | (wdata_r & byte_mask);
      end
      if (!write_r && rw_hit[RW_NS_LO]) begin
        ns_hi_hold_r <= i_ns_time[63:32];
      end
      if (write_r && is_global && addr_r[5:2] == 4'hd) begin
        ns_hi_hold_r <= (ns_hi_hold_r & ~byte_mask) | (wdata_r & byte_mask);
      end
    end
  end

  assign o_ns_load = ns_load_r;
  assign o_ns_load_value = {ns_hi_hold_r, rw_r[RW_NS_LO]};
  assign o_ns_inc = rw_r[RW_NS_INC];

  // sessions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      installed_r      <= '0;
      active_r         <= '0;
      busy_r           <= 1'b0;
      busy_session_r   <= '0;
      last_cmd_r       <= '0;
      sess_cmd_valid_r <= 1'b0;
    end else begin
      sess_cmd_valid_r <= cmd_accept;

      if (i_evt_taken) begin
        if (i_evt_kind inside {SEV_SYN, SEV_FIN, SEV_RST, SEV_RTO_HALT, SEV_REMOVED}) begin
          active_r[i_evt_session] <= 1'b0;
        end
        if (i_evt_kind == SEV_REMOVED) begin
          installed_r[i_evt_session] <= 1'b0;
          if (busy_r && busy_session_r == i_evt_session) begin
            busy_r <= 1'b0;
          end
        end
      end

      if (cmd_accept) begin
        last_cmd_r <= {wdata_r[9:8], 2'd0, cmd_session_field};
        if (cmd_op == SCMD_INSTALL) begin
          installed_r[cmd_session] <= 1'b1;
          active_r[cmd_session]    <= 1'b1;
        end else begin
          active_r[cmd_session] <= 1'b0;
          busy_r                <= 1'b1;
          busy_session_r        <= cmd_session;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_accept) begin
      sess_cmd_r.op      <= cmd_op;
      sess_cmd_r.session <= cmd_session;
      sess_cmd_r.cfg     <= cmd_op == SCMD_INSTALL ? stage_cfg : '0;
      if (cmd_op == SCMD_INSTALL) begin
        port_r[cmd_session] <= stage_cfg.port;
        mss_r[cmd_session]  <= stage_cfg.mss;
      end
    end
  end

  assign o_sess_cmd_valid = sess_cmd_valid_r;
  assign o_sess_cmd = sess_cmd_r;
  assign o_sess_active = active_r;
  assign o_sess_installed = installed_r;
  assign o_sess_port = port_r;
  assign o_sess_mss = mss_r;

  // interrupts
  always_comb begin
    irq_set = i_irq_events;
    irq_set[IRQ_INIT_DONE] = i_init_done && !init_done_r;
    irq_set[IRQ_CMD_DONE] = (sess_cmd_valid_r && sess_cmd_r.op == SCMD_INSTALL) ||
        (i_evt_taken && i_evt_kind == SEV_REMOVED && busy_r && busy_session_r == i_evt_session);
    irq_set[IRQ_SESSION_EVENT] = i_evt_taken;
    irq_clear = (state_r == ENG_EXEC && write_r && is_global && addr_r[5:2] == 4'h6) ?
        wdata_r[7:0] & byte_mask[7:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
      init_done_r  <= 1'b0;
    end else begin
      init_done_r  <= i_init_done;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r        <= |(irq_status_r & ~rw_r[RW_IRQ_MASK][7:0]);
    end
  end

  assign o_irq = irq_r;

  // exported settings
  always_comb begin
    o_cfg = '0;
    o_cfg.enable = rw_r[RW_CTRL][0];
    o_cfg.spec_en = rw_r[RW_CTRL][1];
    o_cfg.raw_fwd_feed = rw_r[RW_CTRL][3:2];
    o_cfg.sent_rpt_en = rw_r[RW_CTRL][4];
    o_cfg.compact_rpt = rw_r[RW_CTRL][5];
    o_cfg.risk_en = rw_r[RW_CTRL][6];
    o_cfg.risk_kill = rw_r[RW_CTRL][7];
    for (int f = 0; f < NUM_FEEDS; f++) begin
      o_cfg.feed_vlan[f].vlan_id = rw_r[RW_FEED_VLAN+f][11:0];
      o_cfg.feed_vlan[f].untagged_ok = rw_r[RW_FEED_VLAN+f][12];
      o_cfg.feed_vlan[f].tag_required = rw_r[RW_FEED_VLAN+f][13];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_cfg.local_mac[p] = {
        rw_r[RW_PORT+PORT_REGS*p+P_LOCAL_MAC_HI][15:0], rw_r[RW_PORT+PORT_REGS*p+P_LOCAL_MAC_LO]
      };
      o_cfg.next_hop_mac[p] = {
        rw_r[RW_PORT+PORT_REGS*p+P_NEXT_HOP_MAC_HI][15:0],
        rw_r[RW_PORT+PORT_REGS*p+P_NEXT_HOP_MAC_LO]
      };
      o_cfg.local_ip[p] = rw_r[RW_PORT+PORT_REGS*p+P_LOCAL_IP];
      o_cfg.port_vlan[p].vlan_id = rw_r[RW_PORT+PORT_REGS*p+P_PORT_VLAN][11:0];
      o_cfg.port_vlan[p].pcp = rw_r[RW_PORT+PORT_REGS*p+P_PORT_VLAN][14:12];
      o_cfg.port_vlan[p].tag_en = rw_r[RW_PORT+PORT_REGS*p+P_PORT_VLAN][15];
      o_cfg.port_entry_cap[p] = entry_cap_limit(rw_r[RW_PORT+PORT_REGS*p+P_PORT_ENTRY_CAP][6:0]);
      o_cfg.quantum[p][CLS_NEW] = rw_r[RW_PORT+PORT_REGS*p+P_QUANTUM_0][11:0];
      o_cfg.quantum[p][CLS_RETX] = rw_r[RW_PORT+PORT_REGS*p+P_QUANTUM_0][27:16];
      o_cfg.quantum[p][CLS_ACK] = rw_r[RW_PORT+PORT_REGS*p+P_QUANTUM_1][11:0];
      o_cfg.quantum[p][CLS_RAW] = rw_r[RW_PORT+PORT_REGS*p+P_QUANTUM_1][27:16];
    end
    o_cfg.ip_ttl = rw_r[RW_IP_TTL][7:0];
    o_cfg.gen_period = rw_r[RW_GEN_PERIOD];
    o_cfg.entry_reserve = entry_reserve_limit(rw_r[RW_ENTRY_RESERVE][5:0]);
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign o_groups[g].ip = group_ip_r[g];
    assign o_groups[g].udp_port = group_port_r[g][15:0];
    assign o_groups[g].feed_en = group_port_r[g][16+:NUM_FEEDS];
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_write = write_r;
  assign o_rsp_resp  = rsp_resp_r;
  assign o_rsp_rdata = rsp_rdata_r;

`ifndef SYNTHESIS
  // sessions that an event of the same cycle uninstalls or stops
  logic [NUM_SESSIONS-1:0] evt_removed;
  logic [NUM_SESSIONS-1:0] evt_stopped;

  always_comb begin
    evt_removed = '0;
    evt_stopped = '0;
    if (i_evt_taken && i_evt_kind == SEV_REMOVED) begin
      evt_removed[i_evt_session] = 1'b1;
    end
    if (i_evt_taken && i_evt_kind inside {SEV_SYN, SEV_FIN, SEV_RST, SEV_RTO_HALT, SEV_REMOVED})
    begin
      evt_stopped[i_evt_session] = 1'b1;
    end
  end

  // An error response leaves every register as it was. Only a session event
  // of the same cycle may still uninstall or stop a session and end a remove.
  error_has_no_side_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ENG_EXEC && write_r && !(rw_any && !rw_refused) && !is_group &&
    !(is_sess_cmd && cmd_ok) &&
    !(is_global && addr_r[5:2] inside {4'h6, 4'hd}) |=> $stable(
      rw_r
  ) && $stable(
      group_ip_r
  ) && $stable(
      group_port_r
  ) && $stable(
      last_cmd_r
  ) && installed_r == $past(
      installed_r & ~evt_removed
  ) && active_r == $past(
      active_r & ~evt_stopped
  ) && busy_r == $past(
      busy_r && !(busy_session_r == i_evt_session && evt_removed != '0)
  ) && !sess_cmd_valid_r);

  mss_blocks_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ENG_EXEC |-> int'(mss_blocks_r) == (int'(rw_r[S_MSS][15:0]) + 16 + 63) / 64);

  refused_command_not_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ENG_EXEC && write_r && is_sess_cmd && !cmd_ok |=> !sess_cmd_valid_r);

  template_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tpl_cfg_valid && !i_tpl_cfg_done |=> o_tpl_cfg_valid && $stable(
      o_tpl_cfg_req
  ));

  counter_data_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_valid |-> state_r == ENG_STAT);

  template_done_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tpl_cfg_done |-> o_tpl_cfg_valid);

  risk_done_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) risk_done |-> state_r == ENG_RISK);

  // the risk unit registers the kill input, which then changes by the write response
  risk_kill_before_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ENG_EXEC && write_r && rw_hit[RW_CTRL] |=> o_cfg.risk_kill == $past(
      rw_merged[7]
  ));

  busy_only_with_remove :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !active_r[busy_session_r]);

  active_only_when_installed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (active_r & ~installed_r) == '0);
`endif

endmodule
