// Garbage collector. The collect pointer g trails the current crossing by the
// retention age. We read the directory entries of the next few sealed
// crossings ahead of time, commit g once it is old enough, sealed and
// unpinned, then splice each non-empty list into its bank and return the
// cells to the buffer manager. Admission of triggers is decided here against
// the same commit, and the trigger unit can hold the commit off a window that
// it has taken but not yet pinned.
module akt_garbage_collector
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    akt_cfg_if.unit cfg,
    akt_xing_if.collector xing,
    akt_dir_rd_if.client dir_rd,
    akt_splice_if.collector splice,
    akt_quota_if.collector quota,
    akt_pin_if.collector pins
);

  localparam int SlotW = $clog2(RING_DEPTH);
  localparam int BankW = $clog2(NUM_BANKS);
  localparam int RetentionW = LatencyW + 1;
  localparam int ReadAhead = 4;
  localparam int AheadW = $clog2(ReadAhead);
  localparam int SpliceDepth = 2;

  // An admitted window's first pin reaches the pin count two cycles after the
  // admission and query_pinned one cycle later, so commits wait that long.
  localparam int PinSettle = 2;

  typedef struct packed {
    cell_t head;
    cell_t tail;
    logic [ListCountW-1:0] count;
  } list_ref_t;

  typedef struct packed {
    list_ref_t list;
    link_idx_t link;
  } splice_ref_t;

  xing_t collect;
  logic commit;

  // Retention and lag. The lag of g behind NOW steps with the strobe and the
  // commit, so no 32-bit difference of the two is formed. Once it reaches
  // CollectLagMax the true lag can no longer be told, so it stays there until
  // the data path is reset, and every crossing then counts as old enough. The
  // strobe comes with the new NOW, so the lag is that of NOW a cycle back and
  // the age test is never early.
  logic [RetentionW-1:0] retention;
  collect_lag_t lag;
  logic lag_full;
  logic old_enough;
  logic past_retention;

  always_ff @(posedge clk) begin
    retention <= RetentionW'(cfg.latency) + RetentionW'(cfg.window) + RetentionW'(cfg.late_margin);
  end

  // The lag one up and one down are kept beside it, so that the commit only
  // picks among registers. Synthesis would otherwise feed the commit into the
  // carry chain of one adder. Out of reset we load the lag and the lag less
  // one, and the lag plus one follows in the first cycle, in which no commit
  // can come, as old_enough is still low.
  collect_lag_t lag_up;
  collect_lag_t lag_down;
  collect_lag_t lag_plus_one;
  collect_lag_t lag_plus_two;
  logic lag_fresh;
  logic step_up;
  logic step_down;

  assign lag_full = lag == CollectLagMax;
  assign lag_plus_one = lag + 1'b1;
  assign lag_plus_two = lag + CollectLagW'(2);
  assign step_up = xing.strobe && !commit && !lag_full;
  assign step_down = commit && !xing.strobe && !lag_full;

  // NOW is at most one crossing short of e when the data path leaves reset
  always_ff @(posedge clk) begin
    if (rst) begin
      lag <= collect_lag_t'($signed(xing.now - cfg.enable_xing));
      lag_down <= collect_lag_t'($signed(xing.now + ~cfg.enable_xing));
      lag_fresh <= 1'b1;
      old_enough <= 1'b0;
      past_retention <= 1'b0;
    end else begin
      lag_fresh <= 1'b0;
      if (lag_fresh) begin
        lag <= xing.strobe ? lag_plus_one : lag;
        lag_up <= xing.strobe ? lag_plus_two : lag_plus_one;
        lag_down <= xing.strobe ? lag : lag_down;
      end else if (step_up) begin
        lag <= lag_up;
        lag_up <= lag_up + 1'b1;
        lag_down <= lag;
      end else if (step_down) begin
        lag <= lag_down;
        lag_up <= lag;
        lag_down <= lag_down - 1'b1;
      end
      old_enough <= !lag[CollectLagW-1] && lag[XingW-1:0] >= XingW'(retention);
      past_retention <= !lag[CollectLagW-1] && lag[XingW-1:0] > XingW'(retention);
    end
  end

  assign pins.lag = lag;

  // Directory reads, up to ReadAhead crossings from g, so that bursts of
  // matcher reads do not starve the commits. We keep the seal test of the
  // read crossing and of the one after it, so reads can go back to back
  // without a 32-bit increment in front of the compare.
  xing_t read_xing;
  xing_t read_next;
  logic sealed_this;
  logic sealed_next;
  logic read_fired;
  logic read_sealed;
  logic read_request;
  logic read_fire;
  logic [AheadW:0] reserved;

  assign read_sealed = read_fired ? sealed_next : sealed_this;
  assign read_request = !rst && reserved != (AheadW + 1)'(ReadAhead) && read_sealed;
  assign read_fire = read_request && dir_rd.req_ready;
  assign dir_rd.req_valid = read_request;
  assign dir_rd.req_xing = read_xing;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_xing <= cfg.enable_xing;
      read_next <= cfg.enable_xing + 1'b1;
      sealed_this <= 1'b0;
      sealed_next <= 1'b0;
      read_fired <= 1'b0;
      reserved <= '0;
    end else begin
      if (read_fire) begin
        read_xing <= read_next;
        read_next <= read_next + 1'b1;
      end
      sealed_this <= $signed(read_xing - xing.sealed) < 0;
      sealed_next <= $signed(read_next - xing.sealed) < 0;
      read_fired <= read_fire;
      reserved <= reserved + (AheadW + 1)'(read_fire) - (AheadW + 1)'(commit);
    end
  end

  // Entries read ahead, in crossing order from g
  logic [AheadW-1:0] ahead_write;
  logic [AheadW-1:0] ahead_read;
  logic [  AheadW:0] ahead_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      ahead_write <= '0;
      ahead_read  <= '0;
      ahead_count <= '0;
    end else begin
      if (dir_rd.rsp_valid) begin
        ahead_write <= ahead_write + 1'b1;
      end
      if (commit) begin
        ahead_read <= ahead_read + 1'b1;
      end
      ahead_count <= ahead_count + (AheadW + 1)'(dir_rd.rsp_valid) - (AheadW + 1)'(commit);
    end
  end

  // Commit of g
  logic pin_fresh;
  logic [1:0] settle;
  logic [NUM_BANKS-1:0] splice_room;

  assign commit = !rst && ahead_count != '0 && old_enough && pin_fresh && !pins.query_pinned &&
      !pins.hold && settle == '0 && &splice_room;

  always_ff @(posedge clk) begin
    if (rst) begin
      collect   <= cfg.enable_xing;
      pin_fresh <= 1'b0;
    end else begin
      if (commit) begin
        collect <= collect + 1'b1;
      end
      pin_fresh <= !commit;
    end
  end

  assign xing.collect = collect;
  assign pins.query_slot = slot_t'(collect[SlotW-1:0]);

  // Admission
  assign pins.admit_expired = $signed(
      pins.admit_first - collect
  ) < 0 || (pins.admit_first == collect && commit);

  always_ff @(posedge clk) begin
    if (rst) begin
      settle <= '0;
    end else if (pins.admit_valid && !pins.admit_expired) begin
      settle <= 2'(PinSettle);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  // Held by a pin past the retention age
  logic held;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= 1'b0;
    end else begin
      held <= pins.query_pinned && pin_fresh && past_retention;
    end
  end

  assign pins.held = held;

  // Per bank: entries read ahead, a two-entry splice queue and the release.
  // The queue lets a bank whose link RAM port is busy fall a crossing behind
  // without holding the commits of the other banks.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    list_ref_t ahead[ReadAhead];
    list_ref_t list;
    splice_ref_t queue[SpliceDepth];
    splice_ref_t front;
    logic queue_write;
    logic queue_read;
    logic [1:0] queue_used;
    logic [BankW-1:0] link;
    logic push;
    logic done;

    always_ff @(posedge clk) begin
      if (dir_rd.rsp_valid) begin
        ahead[ahead_write] <= '{
            head: dir_rd.rsp_entry[bank].head,
            tail: dir_rd.rsp_entry[bank].tail,
            count: dir_rd.rsp_entry[bank].count
        };
      end
    end

    assign list = ahead[ahead_read];
    assign link = BankW'(bank) - collect[BankW-1:0];
    assign push = commit && list.count != '0;
    assign front = queue[queue_read];
    assign done = queue_used != '0 && splice.ready[bank];
    assign splice_room[bank] = queue_used != 2'(SpliceDepth);

    always_ff @(posedge clk) begin
      if (push) begin
        queue[queue_write] <= '{list: list, link: link_idx_t'(link)};
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        queue_write <= 1'b0;
        queue_read  <= 1'b0;
        queue_used  <= '0;
      end else begin
        if (push) begin
          queue_write <= !queue_write;
        end
        if (done) begin
          queue_read <= !queue_read;
        end
        queue_used <= queue_used + 2'(push) - 2'(done);
      end
    end

    assign splice.valid[bank] = queue_used != '0;
    assign splice.head[bank]  = front.list.head;
    assign splice.tail[bank]  = front.list.tail;
    assign splice.count[bank] = front.list.count;

    always_ff @(posedge clk) begin
      if (rst) begin
        quota.release_valid[bank] <= 1'b0;
      end else begin
        quota.release_valid[bank] <= done;
      end
    end

    always_ff @(posedge clk) begin
      if (done) begin
        quota.release_link[bank]  <= front.link;
        quota.release_count[bank] <= front.list.count;
      end
    end
  end

  logic unused;
  assign unused = ^{
      cfg.run,
      cfg.active,
      cfg.orbit_len,
      cfg.orbit_len_written,
      cfg.offset,
      cfg.spy_weight,
      cfg.police_rate,
      cfg.police_burst,
      cfg.trig_busy_level,
      cfg.buf_busy_level,
      cfg.link_reserve,
      cfg.link_cap,
      cfg.resync,
      xing.loaded,
      xing.bcid,
      xing.orbit,
      xing.horizon,
      dir_rd.rsp_xing,
      dir_rd.rsp_entry
  };

endmodule
