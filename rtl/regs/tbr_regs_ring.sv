// =============================================================================
// tbr_regs_ring.sv : rewindable host receive ring of one port
// =============================================================================

module tbr_regs_ring
  import tbr_pkg::*;
  import tbr_regs_pkg::*;
#(
    parameter  int unsigned PORT       = 0,
    parameter  int unsigned DEPTH      = RING_DEPTH_FULL,
    parameter  int unsigned FRAMES_MAX = FRAMES_MAX_FULL,
    parameter  bit          HDR_INFO   = 1'b0,
    localparam int unsigned ADDR_W     = $clog2(DEPTH),
    localparam int unsigned PTR_W      = ADDR_W + 1,
    localparam int unsigned INFO_WORDS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // receive port
    input rx_word_t    i_word,
    input rx_end_t     i_end,
    input cls_result_t i_cls,

    // header words 0 and 1 of another frame format, used with HDR_INFO
    input logic [INFO_WORDS-1:0][31:0] i_hdr_info,

    // duplicate discard
    output dd_req_t     o_dd_req,
    input  dd_verdict_t i_verdict,

    // settings, events and status
    input  logic         [  FILL_W-1:0] i_headroom,
    output count_event_t                o_count,
    output logic                        o_ts_valid,
    output tstamp_t                     o_ts,
    output logic         [  FILL_W-1:0] o_fill,
    output logic         [FRAMES_W-1:0] o_frames,

    // reader side
    output logic        o_accept,
    output logic        o_frame_ready,
    input  logic        i_rd_req,
    output logic        o_rd_grant,
    output logic [31:0] o_rd_data,
    input  logic        i_release,
    input  logic        i_frame_done
);

  localparam int unsigned FRM_W = $clog2(FRAMES_MAX) + 1;
  localparam int unsigned REQ_W = 6;
  localparam int unsigned HCNT_W = $clog2(HDR_WORDS);
  localparam int unsigned SUM_W = LEN_W + 2;

  localparam logic [PTR_W-1:0] HDR_SPAN = PTR_W'(HDR_WORDS);
  localparam logic [PTR_W-1:0] DEPTH_P = PTR_W'(DEPTH);

  // ===========================================================================
  // State
  // ===========================================================================

  // frame being received
  logic                               in_frame_r;
  logic                               owner_r;
  logic                               cand_r;
  logic                               wrote_r;
  logic                               cls_seen_r;
  frame_class_t                       cls_r;

  // ring pointers, one wrap bit above the word address
  logic         [    PTR_W-1:0]       rel_ptr_r;
  logic         [    PTR_W-1:0]       rd_ptr_r;
  logic         [    PTR_W-1:0]       commit_ptr_r;
  logic         [    PTR_W-1:0]       next_start_r;
  logic         [    PTR_W-1:0]       idle_ptr_r;
  logic         [    PTR_W-1:0]       wr_ptr_r;
  logic         [    PTR_W-1:0]       idle_used_r;
  logic         [    PTR_W-1:0]       wr_base_r;
  logic                               wr_inc_r;

  // data write stage
  logic                               wq_valid_r;
  logic         [   ADDR_W-1:0]       wq_addr_r;
  logic         [         31:0]       wq_data_r;

  // kept frame waiting for its verdict
  logic                               pend_r;
  logic                               decided_r;
  logic         [    REQ_W-1:0]       ahead_r;
  logic         [    REQ_W-1:0]       req_out_r;
  logic         [    LEN_W-1:0]       info_len_r;
  tstamp_t                            info_ts_r;
  frame_class_t                       info_cls_r;
  dd_verdict_t                        verdict_r;
  dd_verdict_t                        held_r;

  // frame end arithmetic, two stages behind the end record
  logic         [         15:0]       len_plain_r;
  logic         [         15:0]       len_prp_r;
  logic         [    PTR_W-1:0]       off_plain_r;
  logic         [    PTR_W-1:0]       off_prp_r;
  logic         [    PTR_W-1:0]       off4_plain_r;
  logic         [    PTR_W-1:0]       off4_prp_r;
  logic         [    PTR_W-1:0]       end_plain_r;
  logic         [    PTR_W-1:0]       end_prp_r;
  logic         [    PTR_W-1:0]       end4_plain_r;
  logic         [    PTR_W-1:0]       end4_prp_r;

  // header writer
  logic                               hdr_busy_r;
  logic         [   HCNT_W-1:0]       hdr_cnt_r;
  logic         [   ADDR_W-1:0]       hdr_addr_r;
  logic         [    PTR_W-1:0]       hdr_target_r;
  logic         [HDR_WORDS-1:0][31:0] hdr_word_r;

  // outputs and status
  logic         [    FRM_W-1:0]       frames_r;
  logic                               dd_valid_r;
  dd_req_t                            dd_req_r;
  count_event_t                       count_r;
  logic                               ts_valid_r;
  tstamp_t                            ts_r;
  logic         [    PTR_W-1:0]       fill_r;

  // ===========================================================================
  // Classification of the current frame
  // ===========================================================================

  frame_class_t                       cls_in;
  frame_class_t                       cls_now;
  logic                               word_sof;
  logic                               cls_for_frame;

  assign cls_in = '{
          hit: i_cls.hit,
          entry: i_cls.entry,
          to_host: i_cls.to_host,
          express: i_cls.express,
          tclass: i_cls.tclass
      };

  // a result in a start-word cycle belongs to an earlier frame
  assign word_sof = i_word.valid && i_word.sof;
  assign cls_for_frame = i_cls.valid && !word_sof;

  always_comb begin
    if (cls_for_frame) cls_now = cls_in;
    else if (cls_seen_r && !word_sof) cls_now = cls_r;
    else cls_now = CLASS_MISS;
  end

  // ===========================================================================
  // Word placement
  // ===========================================================================

  logic              frame_on;
  logic              owner_now;
  logic              cand_now;
  logic [ADDR_W-1:0] pos;
  logic [ PTR_W-1:0] pos_next;
  logic [ PTR_W-1:0] idle_next;
  logic [ PTR_W-1:0] wr_next;
  logic              idle_fits;
  logic [ PTR_W-1:0] wr_used_r;
  logic              wr_fits;
  logic              idle_below;
  logic              wr_below;
  logic [ PTR_W-1:0] pos_used;
  logic              has_data;
  logic              fits;
  logic              word_write;
  logic              cand_after;

  // The distances of both write positions from the release position are kept
  // in registers beside the pointers, so the receive word only selects between
  // finished fits and headroom results on its way to the keep decision. The
  // write fit takes the top bit of base plus increment from an AND of the
  // lower base bits, because the adder's carry chain was too slow to reach the
  // write enable.
  assign idle_next  = idle_ptr_r + 1'b1;
  assign wr_next    = wr_ptr_r + 1'b1;
  assign idle_fits  = !idle_used_r[ADDR_W];
  assign wr_used_r  = wr_base_r + PTR_W'(wr_inc_r);
  assign wr_fits    = !(wr_base_r[ADDR_W] ^ (wr_inc_r && (&wr_base_r[ADDR_W-1:0])));
  assign idle_below = FILL_W'(idle_used_r) < i_headroom;
  assign wr_below   = FILL_W'(wr_used_r) < i_headroom;

  assign frame_on   = word_sof || in_frame_r;
  assign owner_now  = frame_on && (word_sof ? !pend_r : owner_r);
  assign cand_now   = frame_on && (word_sof ? !pend_r : cand_r);
  assign pos        = word_sof ? idle_ptr_r[ADDR_W-1:0] : wr_ptr_r[ADDR_W-1:0];
  assign pos_next   = word_sof ? idle_next : wr_next;
  assign has_data   = i_word.nbytes != '0;
  assign pos_used   = word_sof ? idle_used_r : wr_used_r;
  assign fits       = word_sof ? idle_fits : wr_fits;
  assign word_write = i_word.valid && cand_now && has_data && fits;
  assign cand_after = cand_now && (!has_data || fits);

  // ===========================================================================
  // Frame end decision
  // ===========================================================================

  logic end_now;
  logic good;
  logic room_ok;
  logic headroom_ok;
  logic keep;
  logic drop_room;
  logic drop_headroom;
  logic frames_ok;

  assign end_now = i_end.valid;
  assign good = i_end.status == '0;
  assign frames_ok = frames_r < FRM_W'(FRAMES_MAX);
  assign room_ok       = i_word.valid && cand_after && frames_ok &&
                         ((wrote_r && !word_sof) || word_write);
  assign headroom_ok = word_sof ? idle_below : wr_below;
  assign keep = good && cls_now.to_host && room_ok && (cls_now.express || headroom_ok);
  assign drop_room = good && cls_now.to_host && !room_ok;
  assign drop_headroom = good && cls_now.to_host && room_ok && !cls_now.express && !headroom_ok;

  // ===========================================================================
  // Verdict
  // ===========================================================================

  logic                    verdict_mine;
  logic                    accept_now;
  logic                    reject_now;
  logic                    commit_go;
  dd_verdict_t             commit_verdict;
  logic        [REQ_W-1:0] req_out_nxt;

  assign verdict_mine   = verdict_r.valid && pend_r && !decided_r && (ahead_r == '0);
  assign accept_now     = verdict_mine && verdict_r.host_accept;
  assign reject_now     = verdict_mine && !verdict_r.host_accept;
  assign commit_go      = (accept_now || decided_r) && !hdr_busy_r;
  assign commit_verdict = decided_r ? held_r : verdict_r;

  assign req_out_nxt    = req_out_r + REQ_W'(dd_valid_r) - REQ_W'(verdict_r.valid);

  // The caller's header words are taken at the frame end, as the length and
  // stamp are, so they stay with the frame until its commit.
  logic [INFO_WORDS-1:0][31:0] info_hdr;

  if (HDR_INFO) begin : g_info
    logic [INFO_WORDS-1:0][31:0] info_hdr_r;

    always_ff @(posedge i_clk) begin
      if (end_now && !pend_r) info_hdr_r <= i_hdr_info;
    end

    assign info_hdr = info_hdr_r;
  end else begin : g_no_info
    assign info_hdr = '0;
  end

  // fields that supervision or the other header format use
  logic unused_fields;
  assign unused_fields = ^{i_cls.sub_valid, i_cls.sub, info_cls_r.to_host, commit_verdict.valid,
                           commit_verdict.host_accept, commit_verdict.sub_accept, i_hdr_info,
                           info_hdr[0][16:0]};

  // header words of the frame being committed
  logic [HDR_WORDS-1:0][31:0] hdr_build;
  logic                       prp;
  logic [         15:0]       host_len;

  assign prp      = commit_verdict.prp;
  assign host_len = prp ? len_prp_r : len_plain_r;

  always_comb begin
    hdr_build[0] = {
      4'b0,
      info_cls_r.hit,
      prp && commit_verdict.wrong_lan,
      prp ? commit_verdict.lan_id : 4'b0,
      info_cls_r.tclass,
      info_cls_r.express,
      prp,
      1'(PORT),
      host_len
    };
    hdr_build[1] = {
      10'b0, info_cls_r.hit ? info_cls_r.entry : CLASS_W'(0), prp ? commit_verdict.seq : 16'b0
    };
    if (HDR_INFO) begin
      hdr_build[0] = {info_hdr[0][31:17], 1'(PORT), host_len};
      hdr_build[1] = info_hdr[1];
    end
    hdr_build[2] = {2'b0, info_ts_r.ns};
    hdr_build[3] = info_ts_r.sec[31:0];
  end

  // ===========================================================================
  // RAM port: data words, then header words, then reads
  // ===========================================================================

  logic              hdr_write;
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [      31:0] ram_wdata;

  assign hdr_write  = hdr_busy_r && !wq_valid_r;
  assign o_rd_grant = i_rd_req && !wq_valid_r && !hdr_busy_r;
  assign ram_en     = wq_valid_r || hdr_write || o_rd_grant;
  assign ram_we     = wq_valid_r || hdr_write;

  always_comb begin
    if (wq_valid_r) begin
      ram_addr  = wq_addr_r;
      ram_wdata = wq_data_r;
    end else if (hdr_busy_r) begin
      ram_addr  = hdr_addr_r;
      ram_wdata = hdr_word_r[0];
    end else begin
      ram_addr  = rd_ptr_r[ADDR_W-1:0];
      ram_wdata = wq_data_r;
    end
  end

  tbr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(32)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_rd_data)
  );

  // ===========================================================================
  // Receive side registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      owner_r    <= 1'b0;
      cand_r     <= 1'b0;
      wrote_r    <= 1'b0;
      cls_seen_r <= 1'b0;
      cls_r      <= CLASS_MISS;
      wq_valid_r <= 1'b0;
    end else begin
      if (i_cls.valid) cls_r <= cls_in;

      if (word_sof) cls_seen_r <= 1'b0;
      else if (cls_for_frame) cls_seen_r <= 1'b1;

      wq_valid_r <= word_write;

      if (i_word.valid) begin
        if (i_word.eof || end_now) begin
          in_frame_r <= 1'b0;
          wrote_r    <= 1'b0;
        end else begin
          in_frame_r <= frame_on;
          wrote_r    <= (wrote_r && !word_sof) || word_write;
        end
        owner_r <= owner_now;
        cand_r  <= cand_after;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_write) begin
      wq_addr_r <= pos;
      wq_data_r <= i_word.data;
    end
  end

  // ===========================================================================
  // Pointers, pending frame and header writer
  // ===========================================================================

  logic [PTR_W-1:0] end_sel;
  logic [PTR_W-1:0] end4_sel;

  assign end_sel  = prp ? end_prp_r : end_plain_r;
  assign end4_sel = prp ? end4_prp_r : end4_plain_r;

  // Distances after this cycle's pointer updates and release. The distance of
  // the write position is kept as a base and a pending increment of one word.
  // Both outcomes of the release are formed and the release, which follows
  // tready late in the cycle, only picks one of them at the end.
  localparam int unsigned RELEASE_N = 2;

  logic [RELEASE_N-1:0][PTR_W-1:0] idle_after;
  logic [RELEASE_N-1:0][PTR_W-1:0] wr_after;
  logic [RELEASE_N-1:0][PTR_W-1:0] end4_after;
  logic [RELEASE_N-1:0][PTR_W-1:0] wr_base_opt;
  logic [RELEASE_N-1:0][PTR_W-1:0] idle_used_opt;
  logic [    PTR_W-1:0]            wr_base_nxt;
  logic                            wr_inc_nxt;
  logic [    PTR_W-1:0]            idle_used_nxt;

  always_comb begin
    for (int rel = 0; rel < RELEASE_N; rel++) begin
      idle_after[rel] = idle_used_r - PTR_W'(rel);
      wr_after[rel]   = wr_used_r - PTR_W'(rel);
      end4_after[rel] = end4_sel - rel_ptr_r - PTR_W'(rel);
    end
  end

  // Outside a start word the keep decision is formed again with the word
  // known not to start a frame, so that the incoming word and its end record
  // meet the early pointer terms in a single AND-OR before the selection. A
  // start word selects the idle distance whenever no frame is pending, kept
  // or not, so the full keep decision is not needed there.
  logic cont_cand;
  logic cont_room_data;
  logic cont_room_empty;
  logic cont_to_host;
  logic cont_express;
  logic cont_keep;
  logic sel_idle;

  assign cont_cand = in_frame_r && cand_r;
  assign cont_room_data = cont_cand && frames_ok && wr_fits;
  assign cont_room_empty = cont_cand && frames_ok && wrote_r;

  assign cont_to_host    = i_cls.valid ? i_cls.to_host
                         : cls_seen_r ? cls_r.to_host : CLASS_MISS.to_host;
  assign cont_express    = i_cls.valid ? i_cls.express
                         : cls_seen_r ? cls_r.express : CLASS_MISS.express;
  assign cont_keep       = good && cont_to_host && i_word.valid
                           && (has_data ? cont_room_data : cont_room_empty)
                           && (cont_express || wr_below);
  assign sel_idle        = reject_now || (word_sof && !pend_r)
                           || (!word_sof && end_now && in_frame_r && owner_r && !cont_keep);

  always_comb begin
    for (int rel = 0; rel < RELEASE_N; rel++) begin
      if (commit_go) wr_base_opt[rel] = end4_after[rel];
      else if (sel_idle) wr_base_opt[rel] = idle_after[rel];
      else wr_base_opt[rel] = wr_after[rel];
    end
    wr_inc_nxt    = word_write && !commit_go && !reject_now && !(end_now && !keep && owner_now);
    idle_used_opt = commit_go ? end4_after : idle_after;
  end

  assign wr_base_nxt   = wr_base_opt[i_release];
  assign idle_used_nxt = idle_used_opt[i_release];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_used_r <= HDR_SPAN;
      wr_base_r   <= HDR_SPAN;
      wr_inc_r    <= 1'b0;
    end else begin
      idle_used_r <= idle_used_nxt;
      wr_base_r   <= wr_base_nxt;
      wr_inc_r    <= wr_inc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_ptr_r    <= '0;
      rd_ptr_r     <= '0;
      commit_ptr_r <= '0;
      next_start_r <= '0;
      idle_ptr_r   <= HDR_SPAN;
      wr_ptr_r     <= HDR_SPAN;
      pend_r       <= 1'b0;
      decided_r    <= 1'b0;
      ahead_r      <= '0;
      req_out_r    <= '0;
      verdict_r    <= '0;
      hdr_busy_r   <= 1'b0;
      hdr_cnt_r    <= '0;
      frames_r     <= '0;
    end else begin
      verdict_r <= i_verdict;
      req_out_r <= req_out_nxt;

      // writes and rewinds of the receive side
      if (word_write) wr_ptr_r <= pos_next;
      else if (word_sof && !pend_r) wr_ptr_r <= idle_ptr_r;

      if (end_now) begin
        if (keep) begin
          pend_r  <= 1'b1;
          ahead_r <= req_out_nxt;
        end else if (owner_now) begin
          wr_ptr_r <= idle_ptr_r;
        end
      end

      // verdicts of earlier requests pass by the pending frame
      if (verdict_r.valid && pend_r && !decided_r && (ahead_r != '0)) ahead_r <= ahead_r - 1'b1;

      if (accept_now && hdr_busy_r) decided_r <= 1'b1;

      if (reject_now) begin
        pend_r   <= 1'b0;
        wr_ptr_r <= idle_ptr_r;
      end

      // commit start: the slot after the frame becomes the next header slot
      if (commit_go) begin
        pend_r       <= 1'b0;
        decided_r    <= 1'b0;
        next_start_r <= end_sel;
        idle_ptr_r   <= end4_sel;
        wr_ptr_r     <= end4_sel;
        hdr_busy_r   <= 1'b1;
        hdr_cnt_r    <= '0;
      end

      if (hdr_write) begin
        hdr_cnt_r <= hdr_cnt_r + 1'b1;
        if (hdr_cnt_r == HCNT_W'(HDR_WORDS - 1)) begin
          hdr_busy_r   <= 1'b0;
          commit_ptr_r <= hdr_target_r;
        end
      end

      // reader side
      if (o_rd_grant) rd_ptr_r <= rd_ptr_r + 1'b1;
      if (i_release) rel_ptr_r <= rel_ptr_r + 1'b1;

      frames_r <= frames_r + FRM_W'(accept_now) - FRM_W'(i_frame_done);
    end
  end

  // Frame data is captured at every frame end while no frame is pending, kept
  // or not. A kept frame always ends with no frame pending, and the enable then
  // does not wait for the keep decision.
  always_ff @(posedge i_clk) begin
    if (end_now && !pend_r) begin
      info_len_r <= i_end.length;
      info_ts_r  <= i_end.ts;
      info_cls_r <= cls_now;
    end
    if (accept_now && hdr_busy_r) held_r <= verdict_r;
  end

  // frame end arithmetic: host lengths and the ring position after the frame
  always_ff @(posedge i_clk) begin
    // words after the slot: ceil((length - 4) / 4), or ceil((length - 10) / 4)
    if (info_len_r < LEN_W'(FCS_BYTES)) begin
      len_plain_r  <= '0;
      off_plain_r  <= HDR_SPAN;
      off4_plain_r <= HDR_SPAN + HDR_SPAN;
    end else begin
      len_plain_r  <= 16'(info_len_r - LEN_W'(FCS_BYTES));
      off_plain_r  <= PTR_W'((SUM_W'(info_len_r) + SUM_W'(15)) >> 2);
      off4_plain_r <= PTR_W'((SUM_W'(info_len_r) + SUM_W'(31)) >> 2);
    end

    if (info_len_r < LEN_W'(FCS_BYTES + RCT_BYTES)) begin
      len_prp_r  <= '0;
      off_prp_r  <= HDR_SPAN;
      off4_prp_r <= HDR_SPAN + HDR_SPAN;
    end else begin
      len_prp_r  <= 16'(info_len_r - LEN_W'(FCS_BYTES + RCT_BYTES));
      off_prp_r  <= PTR_W'((SUM_W'(info_len_r) + SUM_W'(9)) >> 2);
      off4_prp_r <= PTR_W'((SUM_W'(info_len_r) + SUM_W'(25)) >> 2);
    end

    end_plain_r  <= next_start_r + off_plain_r;
    end_prp_r    <= next_start_r + off_prp_r;
    end4_plain_r <= next_start_r + off4_plain_r;
    end4_prp_r   <= next_start_r + off4_prp_r;
  end

  // header writer words, shifted out one per write
  always_ff @(posedge i_clk) begin
    if (commit_go) begin
      hdr_word_r   <= hdr_build;
      hdr_addr_r   <= next_start_r[ADDR_W-1:0];
      hdr_target_r <= end_sel;
    end else if (hdr_write) begin
      hdr_word_r <= {32'b0, hdr_word_r[HDR_WORDS-1:1]};
      hdr_addr_r <= hdr_addr_r + 1'b1;
    end
  end

  // ===========================================================================
  // Requests, events and status
  // ===========================================================================

  logic [PTR_W-1:0] occ_ptr;

  assign occ_ptr = (pend_r || (in_frame_r && wrote_r)) ? wr_ptr_r : next_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dd_valid_r <= 1'b0;
      count_r    <= '0;
      ts_valid_r <= 1'b0;
      fill_r     <= '0;
    end else begin
      dd_valid_r                      <= end_now;
      ts_valid_r                      <= end_now && good;
      fill_r                          <= occ_ptr - rel_ptr_r;

      count_r                         <= '0;
      count_r[CNT_RX_GOOD]            <= end_now && good;
      count_r[CNT_RX_CRC_ERR]         <= end_now && i_end.status.crc_err;
      count_r[CNT_RX_RX_ER]           <= end_now && i_end.status.rx_er;
      count_r[CNT_RX_RUNT]            <= end_now && i_end.status.runt;
      count_r[CNT_RX_OVERSIZE]        <= end_now && i_end.status.oversize;
      count_r[CNT_RX_OVERFLOW]        <= end_now && i_end.status.overflow;
      count_r[CNT_RX_ABORT]           <= end_now && i_end.status.abort;
      count_r[CNT_HOST_DROP_ROOM]     <= end_now && drop_room;
      count_r[CNT_HOST_DROP_HEADROOM] <= end_now && drop_headroom;
      count_r[CNT_HOST_PRP]           <= accept_now && verdict_r.prp;
      count_r[CNT_HOST_NON_PRP]       <= accept_now && !verdict_r.prp;
      count_r[CNT_DD_DISCARD]         <= reject_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_now) begin
      dd_req_r.valid   <= 1'b1;
      dd_req_r.src     <= i_end.src;
      dd_req_r.length  <= i_end.length;
      dd_req_r.vlan    <= 1'b0;  // set from the header extract by tbr_dd_tag
      dd_req_r.good    <= good;
      dd_req_r.trailer <= i_end.trailer;
      dd_req_r.stored  <= keep || !cls_now.to_host;
      ts_r             <= i_end.ts;
    end
  end

  always_comb begin
    o_dd_req       = dd_req_r;
    o_dd_req.valid = dd_valid_r;
  end
  assign o_count       = count_r;
  assign o_ts_valid    = ts_valid_r;
  assign o_ts          = ts_r;
  assign o_fill        = FILL_W'(fill_r);
  assign o_frames      = FRAMES_W'(frames_r);
  assign o_accept      = accept_now;
  assign o_frame_ready = commit_ptr_r != rd_ptr_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // distances from the release position, in ring order
  logic [PTR_W-1:0] rd_used;
  logic [PTR_W-1:0] commit_used;
  logic [PTR_W-1:0] start_used;
  logic [PTR_W-1:0] wr_used;

  assign rd_used     = rd_ptr_r - rel_ptr_r;
  assign commit_used = commit_ptr_r - rel_ptr_r;
  assign start_used  = next_start_r - rel_ptr_r;
  assign wr_used     = wr_ptr_r - rel_ptr_r;

  initial begin
    assert (DEPTH >= 8 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("tbr_regs_ring: depth %0d is not a power of two of at least 8", DEPTH);
  end

  // ring order: release <= read <= commit <= next header slot <= full
  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_used <= commit_used) && (commit_used <= start_used) && (start_used <= DEPTH_P));

  // the idle write position sits one header slot after the next start
  a_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_ptr_r == next_start_r + HDR_SPAN);

  // the commit pointer trails the next start only while a header is written
  a_commit_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_busy_r ? (hdr_target_r == next_start_r) : (commit_ptr_r == next_start_r));

  // a written word never overtakes the release position
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !word_write || (pos_used < DEPTH_P));

  // the distance registers follow their pointers
  a_used_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_used_r == wr_ptr_r - rel_ptr_r) && (idle_used_r == idle_ptr_r - rel_ptr_r));

  // a frame is kept only while no frame is pending
  a_keep_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(end_now && keep) || !pend_r);

  // the fill never exceeds the ring
  a_fill_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= DEPTH_P);

  // a waiting or written frame lies after the next header slot
  a_wr_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pend_r || wrote_r) || ((wr_ptr_r - next_start_r) >= HDR_SPAN + 1'b1) &&
    (wr_used <= DEPTH_P));

  // accepted frames stay within the limit that sizes the commit-order FIFO
  a_frames_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r <= FRM_W'(FRAMES_MAX));

  // a kept frame waiting for its verdict has a frame slot left
  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pend_r && !decided_r) || (frames_r < FRM_W'(FRAMES_MAX)));

  // a frame is released only after it was accepted
  a_frame_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_frame_done || (frames_r != '0));

  // a word is released only after it was read, and read only once committed
  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_release || (rd_used != '0));

  a_read_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_rd_grant || (rd_ptr_r != commit_ptr_r));

  // a verdict only answers an open request
  a_verdict_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !verdict_r.valid || (req_out_r != '0));

  a_req_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_out_r != '1);

  // the end arithmetic has settled before the verdict of its frame acts
  a_decided_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !decided_r || pend_r);

`ifndef FORMAL
  // the frame-end record comes with the end word
  a_end_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end.valid == (i_word.valid && i_word.eof));

  // a start word only after the previous frame ended
  a_sof_after_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_word.valid && i_word.sof) |-> !in_frame_r);

  // a good frame carries its classification result by its end
  a_good_classified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_now && good && in_frame_r) |-> (cls_for_frame || cls_seen_r));

  // The request follows the frame-end record by exactly one cycle. A record
  // in the last cycle of a reset is ignored, and the reset is sampled here
  // because the disable sees it released already.
  a_req_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_end.valid && i_rst_n) |=> o_dd_req.valid);

  a_req_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dd_req.valid |-> $past(i_end.valid));

  // the write stage and the pointer updates never collide
  a_no_commit_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_go || reject_now) |-> !word_write && !(end_now && keep));

  // the end positions are computed at least two cycles after the end record
  a_end_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (end_now && keep) |=> !verdict_mine ##1 !verdict_mine);
`endif
`endif

endmodule
