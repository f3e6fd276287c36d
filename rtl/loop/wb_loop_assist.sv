// =============================================================================
// wb_loop_assist.sv : hardware carrier and code loops
// =============================================================================
module wb_loop_assist
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    parameter  int NUM_ARMS     = 6,
    parameter  int NUM_BANDS    = 2,
    localparam int TRACK_ARMS   = (NUM_ARMS == MAX_ARMS) ? NUM_ARMS - 1 : NUM_ARMS,
    localparam int TRACK_VALS   = 2 * TRACK_ARMS,
    localparam int HDR_W        = $bits(dump_hdr_t),
    localparam int RECORD_W     = HDR_W + TRACK_VALS * ACC_W
) (
    input logic clk,
    input logic rst_n,

    wb_loop_req_if.loop req,
    wb_bank_if.master   rate_port,
    wb_bank_if.master   loop_port,
    wb_rec_rd_if.client rec,

    input logic [NUM_BANDS-1:0][FREQ_W-1:0] if_word
);

  localparam int IDX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  typedef struct packed {
    logic            code_applied;
    logic            carr_applied;
    logic [CH_W-1:0] ch;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_FETCH   = 3'd1,
    SEQ_READ    = 3'd2,
    SEQ_COMPUTE = 3'd3,
    SEQ_WRITE   = 3'd4
  } seq_state_e;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  // Requests and grants of the scheduler are registered before any decision,
  // so no path runs from its arbitration into the sequencer state.
  logic   push_q;
  entry_t push_entry_q;
  entry_t pop_entry;
  logic   pop;
  logic   pop_valid;
  logic   not_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) push_q <= 1'b0;
    else push_q <= req.req_valid;
    push_entry_q <= '{
        code_applied: req.req_code_applied,
        carr_applied: req.req_carr_applied,
        ch: req.req_ch
    };
  end

  // The queue depth is the channel count, so its fill level is only watched
  // by the checker.
  /* verilator lint_off PINCONNECTEMPTY */
  wb_loop_queue #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ENTRY_W     (ENTRY_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push_q),
      .push_entry(push_entry_q),
      .pop       (pop),
      .pop_valid (pop_valid),
      .pop_entry (pop_entry),
      .not_empty (not_empty),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  seq_state_e state_q;
  logic       carr_applied_q;
  logic       code_applied_q;
  logic       rate_pending_q;
  logic       loop_pending_q;
  logic       rec_pending_q;
  logic       rate_gnt_q;
  logic       loop_gnt_q;
  logic       rec_gnt_q;
  logic       rate_got_q;
  logic       loop_got_q;
  logic       rec_got_q;
  logic       rate_req_q;
  logic       loop_req_q;
  logic       rec_req_q;
  logic       done_q;
  logic       write_load_q;

  logic       stopping_now;
  logic       rate_load;
  logic       loop_load;
  logic       record_load;
  logic       reads_done;
  logic       hw_mode;
  logic       writes_left;
  logic       core_start;
  logic       core_done;
  logic       read_start;
  logic       write_start;
  logic       rate_pending;
  logic       loop_pending;
  logic       rec_pending;
  rate_row_t  rate_new;
  loop_row_t  loop_new;

  assign pop          = (state_q == SEQ_IDLE) && not_empty;
  assign stopping_now = req.stopping[pop_entry.ch[IDX_W-1:0]];

  assign rate_load    = (state_q == SEQ_READ) && rate_port.rvalid;
  assign loop_load    = (state_q == SEQ_READ) && loop_port.rvalid;
  assign record_load  = (state_q == SEQ_READ) && rec.rvalid;
  assign reads_done   = rate_got_q && loop_got_q && rec_got_q;
  assign core_start   = (state_q == SEQ_READ) && reads_done && hw_mode;

  // A request is withdrawn in the cycle after its grant. The request flops
  // drive only their ports, so the sequencer reads the same state from the
  // pending flags and registered grants.
  assign writes_left  = (rate_pending_q && !rate_gnt_q) || (loop_pending_q && !loop_gnt_q);

  // Pending requests
  // A new request wins over the grant of the one before. The last fields of
  // the new rows are final at the edge that ends the core's last step, so
  // the writes start a cycle later with the rows taken into the port
  // registers.
  assign read_start   = (state_q == SEQ_FETCH) && pop_valid && !stopping_now;
  assign write_start  = write_load_q;
  assign rate_pending = read_start || write_start || (rate_pending_q && !rate_gnt_q);
  assign loop_pending = read_start || write_start || (loop_pending_q && !loop_gnt_q);
  assign rec_pending  = read_start || (rec_pending_q && !rec_gnt_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= SEQ_IDLE;
      rate_pending_q <= 1'b0;
      loop_pending_q <= 1'b0;
      rec_pending_q  <= 1'b0;
      rate_gnt_q     <= 1'b0;
      loop_gnt_q     <= 1'b0;
      rec_gnt_q      <= 1'b0;
      rate_got_q     <= 1'b0;
      loop_got_q     <= 1'b0;
      rec_got_q      <= 1'b0;
      rate_req_q     <= 1'b0;
      loop_req_q     <= 1'b0;
      rec_req_q      <= 1'b0;
      done_q         <= 1'b0;
      write_load_q   <= 1'b0;
    end else begin
      done_q         <= 1'b0;
      write_load_q   <= (state_q == SEQ_COMPUTE) && core_done;
      rate_gnt_q     <= rate_port.gnt;
      loop_gnt_q     <= loop_port.gnt;
      rec_gnt_q      <= rec.gnt;
      rate_pending_q <= rate_pending;
      loop_pending_q <= loop_pending;
      rec_pending_q  <= rec_pending;
      // Each request is a flop of its own, so it leaves the block from a
      // register and a grant reaches it through a single gate.
      rate_req_q     <= rate_pending && !rate_port.gnt;
      loop_req_q     <= loop_pending && !loop_port.gnt;
      rec_req_q      <= rec_pending && !rec.gnt;
      if (rate_load) rate_got_q <= 1'b1;
      if (loop_load) loop_got_q <= 1'b1;
      if (record_load) rec_got_q <= 1'b1;

      unique case (state_q)
        SEQ_IDLE: begin
          if (pop) state_q <= SEQ_FETCH;
        end

        SEQ_FETCH: begin
          if (pop_valid) begin
            rate_got_q <= 1'b0;
            loop_got_q <= 1'b0;
            rec_got_q  <= 1'b0;
            if (stopping_now) begin
              done_q  <= 1'b1;
              state_q <= SEQ_IDLE;
            end else begin
              state_q <= SEQ_READ;
            end
          end
        end

        SEQ_READ: begin
          if (reads_done) begin
            if (hw_mode) begin
              state_q <= SEQ_COMPUTE;
            end else begin
              done_q  <= 1'b1;
              state_q <= SEQ_IDLE;
            end
          end
        end

        // both rows are requested once the last field is final
        SEQ_COMPUTE: begin
          if (core_done) state_q <= SEQ_WRITE;
        end

        SEQ_WRITE: begin
          if (!write_start && !writes_left) begin
            done_q  <= 1'b1;
            state_q <= SEQ_IDLE;
          end
        end

        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == SEQ_FETCH) && pop_valid) begin
      carr_applied_q <= pop_entry.carr_applied;
      code_applied_q <= pop_entry.code_applied;
    end
  end

  // The last write grant ends the update. Only the checker and the testbench
  // watch it, since the sequencer acts on the registered grants.
  /* verilator lint_off UNUSEDSIGNAL */
  logic update_end;
  /* verilator lint_on UNUSEDSIGNAL */

  logic rate_open;
  logic loop_open;

  assign rate_open = rate_pending_q && !rate_gnt_q;
  assign loop_open = loop_pending_q && !loop_gnt_q;
  assign update_end = (state_q == SEQ_WRITE) && (rate_open || loop_open)
                      && (!rate_open || rate_port.gnt) && (!loop_open || loop_port.gnt);

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  // block index and offset of the record are not used by the loops
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_header = ^rec.rdata[HDR_W-1:SEQ_W];

  /* verilator lint_off PINCONNECTEMPTY */
  wb_loop_core #(
      .NUM_ARMS (NUM_ARMS),
      .NUM_BANDS(NUM_BANDS)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .rate_load   (rate_load),
      .rate_in     (rate_row_t'(rate_port.rdata)),
      .loop_load   (loop_load),
      .loop_in     (loop_row_t'(loop_port.rdata)),
      .record_load (record_load),
      .values_in   (rec.rdata[RECORD_W-1:HDR_W]),
      .seq_in      (rec.rdata[SEQ_W-1:0]),
      .if_word     (if_word),
      .start       (core_start),
      .carr_applied(carr_applied_q),
      .code_applied(code_applied_q),
      .hw_mode     (hw_mode),
      .busy        (),
      .done        (core_done),
      .rate_out    (rate_new),
      .loop_out    (loop_new),
      .cordic_start(),
      .cordic_last ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  // Every output leaves a register of its own. The channel is loaded with
  // each request and the rows when the writes start.
  logic                 rate_we_q;
  logic                 loop_we_q;
  logic      [CH_W-1:0] rate_ch_q;
  logic      [CH_W-1:0] loop_ch_q;
  logic      [CH_W-1:0] rec_ch_q;
  logic      [CH_W-1:0] done_ch_q;
  rate_row_t            rate_wdata_q;
  loop_row_t            loop_wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_we_q <= 1'b0;
      loop_we_q <= 1'b0;
      rate_ch_q <= '0;
      loop_ch_q <= '0;
      rec_ch_q  <= '0;
      done_ch_q <= '0;
    end else begin
      if (read_start || write_start) begin
        rate_we_q <= write_start;
        loop_we_q <= write_start;
      end
      if (read_start) begin
        rate_ch_q <= pop_entry.ch;
        loop_ch_q <= pop_entry.ch;
        rec_ch_q  <= pop_entry.ch;
      end
      if ((state_q == SEQ_FETCH) && pop_valid) done_ch_q <= pop_entry.ch;
    end
  end

  always_ff @(posedge clk) begin
    if (write_start) begin
      rate_wdata_q <= rate_new;
      loop_wdata_q <= loop_new;
    end
  end

  assign rate_port.req   = rate_req_q;
  assign rate_port.we    = rate_we_q;
  assign rate_port.ch    = rate_ch_q;
  assign rate_port.wdata = rate_wdata_q;

  assign loop_port.req   = loop_req_q;
  assign loop_port.we    = loop_we_q;
  assign loop_port.ch    = loop_ch_q;
  assign loop_port.wdata = loop_wdata_q;

  assign rec.req         = rec_req_q;
  assign rec.ch          = rec_ch_q;

  assign req.done_valid  = done_q;
  assign req.done_ch     = done_ch_q;

endmodule
