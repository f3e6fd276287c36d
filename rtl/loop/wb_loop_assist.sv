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
  entry_t push_entry;
  entry_t pop_entry;
  logic   pop;
  logic   pop_valid;
  logic   not_empty;

  assign push_entry = '{
          code_applied: req.req_code_applied,
          carr_applied: req.req_carr_applied,
          ch: req.req_ch
      };

  // The queue depth is the channel count, so its fill level is only watched
  // by the checker.
  /* verilator lint_off PINCONNECTEMPTY */
  wb_loop_queue #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ENTRY_W     (ENTRY_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (req.req_valid),
      .push_entry(push_entry),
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
  seq_state_e                        state_q;
  entry_t                            entry_q;
  logic                              rate_pending_q;
  logic                              loop_pending_q;
  logic                              rec_pending_q;
  logic                              rate_wait_q;
  logic                              loop_wait_q;
  logic                              rec_wait_q;
  logic                              done_q;

  rate_row_t                         rate_q;
  loop_row_t                         loop_q;
  logic       [TRACK_VALS*ACC_W-1:0] values_q;
  logic       [           SEQ_W-1:0] seq_q;
  logic       [          FREQ_W-1:0] if_word_q;

  logic                              stopping_now;
  logic                              reads_done;
  logic                              hw_mode;
  loop_row_t                         loop_read;
  logic                              write_now;
  logic                              writes_done;
  logic                              update_end;
  logic                              core_start;
  logic                              core_done;
  rate_row_t                         rate_new;
  loop_row_t                         loop_new;

  assign pop = (state_q == SEQ_IDLE) && not_empty;
  assign stopping_now = req.stopping[pop_entry.ch[IDX_W-1:0]];

  // The last read data arrives in this cycle, and the mode is taken from it
  // when it is the loop row, so the update starts while the rows are stored.
  assign reads_done = !rate_pending_q && !loop_pending_q && !rec_pending_q
                      && (!rate_wait_q || rate_port.rvalid) && (!loop_wait_q || loop_port.rvalid)
                      && (!rec_wait_q || rec.rvalid);
  assign loop_read = loop_row_t'(loop_port.rdata);
  assign hw_mode = (loop_wait_q && loop_port.rvalid) ? loop_read.coef.mode[MODE_HW]
                                                     : loop_q.coef.mode[MODE_HW];
  assign core_start = (state_q == SEQ_READ) && reads_done && hw_mode;

  // both rows are requested in the last step of the update
  assign write_now = (state_q == SEQ_COMPUTE) && core_done;
  assign writes_done = (!rate_port.req || rate_port.gnt) && (!loop_port.req || loop_port.gnt);
  assign update_end = ((state_q == SEQ_WRITE) || write_now) && writes_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= SEQ_IDLE;
      rate_pending_q <= 1'b0;
      loop_pending_q <= 1'b0;
      rec_pending_q  <= 1'b0;
      rate_wait_q    <= 1'b0;
      loop_wait_q    <= 1'b0;
      rec_wait_q     <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // read data
      if (rate_port.rvalid) rate_wait_q <= 1'b0;
      if (loop_port.rvalid) loop_wait_q <= 1'b0;
      if (rec.rvalid) rec_wait_q <= 1'b0;

      unique case (state_q)
        SEQ_IDLE: begin
          if (pop) state_q <= SEQ_FETCH;
        end

        SEQ_FETCH: begin
          if (pop_valid) begin
            if (stopping_now) begin
              done_q  <= 1'b1;
              state_q <= SEQ_IDLE;
            end else begin
              rate_pending_q <= 1'b1;
              loop_pending_q <= 1'b1;
              rec_pending_q  <= 1'b1;
              state_q        <= SEQ_READ;
            end
          end
        end

        SEQ_READ: begin
          if (rate_port.gnt) begin
            rate_pending_q <= 1'b0;
            rate_wait_q    <= 1'b1;
          end
          if (loop_port.gnt) begin
            loop_pending_q <= 1'b0;
            loop_wait_q    <= 1'b1;
          end
          if (rec.gnt) begin
            rec_pending_q <= 1'b0;
            rec_wait_q    <= 1'b1;
          end
          if (reads_done) begin
            if (hw_mode) begin
              state_q <= SEQ_COMPUTE;
            end else begin
              done_q  <= 1'b1;
              state_q <= SEQ_IDLE;
            end
          end
        end

        SEQ_COMPUTE: begin
          if (write_now) begin
            rate_pending_q <= !rate_port.gnt;
            loop_pending_q <= !loop_port.gnt;
            if (update_end) begin
              done_q  <= 1'b1;
              state_q <= SEQ_IDLE;
            end else begin
              state_q <= SEQ_WRITE;
            end
          end
        end

        SEQ_WRITE: begin
          if (rate_port.gnt) rate_pending_q <= 1'b0;
          if (loop_port.gnt) loop_pending_q <= 1'b0;
          if (update_end) begin
            done_q  <= 1'b1;
            state_q <= SEQ_IDLE;
          end
        end

        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Captured rows and record
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if ((state_q == SEQ_FETCH) && pop_valid) entry_q <= pop_entry;
    if (rate_port.rvalid && rate_wait_q) begin
      rate_q    <= rate_row_t'(rate_port.rdata);
      if_word_q <= if_word[(NUM_BANDS > 1) ? int'(rate_port.rdata[RATE_ROW_W-1]) : 0];
    end
    if (loop_port.rvalid && loop_wait_q) loop_q <= loop_read;
    if (rec.rvalid && rec_wait_q) begin
      values_q <= rec.rdata[RECORD_W-1:HDR_W];
      seq_q    <= rec.rdata[SEQ_W-1:0];
    end
  end

  // block index and offset of the record are not used by the loops
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_header = ^rec.rdata[HDR_W-1:SEQ_W];

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  wb_loop_core #(
      .NUM_ARMS(NUM_ARMS)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (core_start),
      .rate        (rate_q),
      .loop_in     (loop_q),
      .values      (values_q),
      .seq         (seq_q),
      .if_word     (if_word_q),
      .carr_applied(entry_q.carr_applied),
      .code_applied(entry_q.code_applied),
      .busy        (),
      .done        (core_done),
      .rate_out    (rate_new),
      .loop_out    (loop_new),
      .cordic_start(),
      .cordic_last ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic writing;

  assign writing         = (state_q == SEQ_WRITE) || write_now;

  assign rate_port.req   = rate_pending_q || write_now;
  assign rate_port.we    = writing;
  assign rate_port.ch    = entry_q.ch;
  assign rate_port.wdata = rate_new;

  assign loop_port.req   = loop_pending_q || write_now;
  assign loop_port.we    = writing;
  assign loop_port.ch    = entry_q.ch;
  assign loop_port.wdata = loop_new;

  assign rec.req         = rec_pending_q;
  assign rec.ch          = entry_q.ch;

  assign req.done_valid  = done_q;
  assign req.done_ch     = entry_q.ch;

endmodule
