// Acquisition noncoherent accumulator

module snf_acq_accum
  import snf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Energy of one step
    input logic                  i_valid,
    input logic                  i_first,
    input logic                  i_last,
    input logic                  i_end,
    input logic [  OFFSET_W-1:0] i_offset,
    input logic [ACQ_CELL_W-1:0] i_energy[ACQ_BINS],

    // Final words of the last dwell
    output logic                  o_valid,
    output logic                  o_end,
    output logic [  OFFSET_W-1:0] o_offset,
    output logic [ACQ_CELL_W-1:0] o_energy[ACQ_BINS]
);

  localparam int BANKS = 8;
  localparam int BANK_W = $clog2(BANKS);
  localparam int WORDS = ACQ_OFFSETS / BANKS;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int WORD_W = ACQ_BINS * ACQ_CELL_W;
  localparam int WRITE_LAG = 3;
  localparam int RING = 4;
  localparam int RING_W = $clog2(RING);
  localparam logic [ACQ_CELL_W-1:0] ENERGY_MAX = '1;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [OFFSET_W-1:0] offset;
  } pending_t;

  // Read and write ports of the banks
  logic     [ BANKS-1:0] bank_en;
  logic     [ BANKS-1:0] bank_we;
  logic     [ADDR_W-1:0] bank_addr     [BANKS];
  logic     [WORD_W-1:0] bank_rdata    [BANKS];
  logic     [WORD_W-1:0] write_word;

  logic     [RING_W-1:0] step_r;
  pending_t              ring_r        [ RING];
  logic     [WORD_W-1:0] ring_word_r   [ RING];
  pending_t              release_entry;
  logic                  release_write;
  logic     [BANK_W-1:0] read_bank;
  logic     [BANK_W-1:0] write_bank;
  logic                  read;

  // Read the current offset, write the one read three steps earlier
  assign read = i_valid && !i_first;
  assign read_bank = i_offset[BANK_W-1:0];
  assign release_entry = ring_r[step_r+RING_W'(RING-WRITE_LAG)];
  assign release_write = i_valid && release_entry.valid && release_entry.write;
  assign write_bank = release_entry.offset[BANK_W-1:0];
  assign write_word = ring_word_r[step_r+RING_W'(RING-WRITE_LAG)];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_we[b] = release_write && (write_bank == BANK_W'(b));
      bank_en[b] = bank_we[b] || (read && (read_bank == BANK_W'(b)));
      bank_addr[b] = bank_we[b] ? release_entry.offset[OFFSET_W-1:BANK_W] :
          i_offset[OFFSET_W-1:BANK_W];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    snf_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(write_word),
        .o_rdata(bank_rdata[b])
    );
  end

  // Step counter for the write ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) step_r <= '0;
    else if (i_valid) step_r <= step_r + RING_W'(1);
  end

  // Hold the step while the read completes
  logic                  hold_valid_r;
  logic                  hold_first_r;
  logic                  hold_last_r;
  logic                  hold_end_r;
  logic [  OFFSET_W-1:0] hold_offset_r;
  logic [    BANK_W-1:0] hold_bank_r;
  logic [    RING_W-1:0] hold_step_r;
  logic [ACQ_CELL_W-1:0] hold_energy_r [ACQ_BINS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) hold_valid_r <= 1'b0;
    else hold_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hold_first_r <= i_first;
      hold_last_r <= i_last;
      hold_end_r <= i_end;
      hold_offset_r <= i_offset;
      hold_bank_r <= read_bank;
      hold_step_r <= step_r;
      hold_energy_r <= i_energy;
    end
  end

  // Register the word read from the bank
  logic                  add_valid_r;
  logic                  add_first_r;
  logic                  add_last_r;
  logic                  add_end_r;
  logic [  OFFSET_W-1:0] add_offset_r;
  logic [    RING_W-1:0] add_step_r;
  logic [    WORD_W-1:0] old_word_r;
  logic [ACQ_CELL_W-1:0] add_energy_r [ACQ_BINS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) add_valid_r <= 1'b0;
    else add_valid_r <= hold_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (hold_valid_r) begin
      add_first_r <= hold_first_r;
      add_last_r <= hold_last_r;
      add_end_r <= hold_end_r;
      add_offset_r <= hold_offset_r;
      add_step_r <= hold_step_r;
      old_word_r <= bank_rdata[hold_bank_r];
      add_energy_r <= hold_energy_r;
    end
  end

  // Add with saturation, the first dwell writes the energy alone
  logic [  WORD_W-1:0] sum_word;
  logic [ACQ_CELL_W:0] sum_wide [ACQ_BINS];

  always_comb begin
    for (int k = 0; k < ACQ_BINS; k++) begin
      sum_wide[k] = {1'b0, add_energy_r[k]};
      if (!add_first_r) sum_wide[k] += {1'b0, old_word_r[k*ACQ_CELL_W+:ACQ_CELL_W]};
      sum_word[k*ACQ_CELL_W+:ACQ_CELL_W] = sum_wide[k][ACQ_CELL_W] ? ENERGY_MAX :
          sum_wide[k][ACQ_CELL_W-1:0];
    end
  end

  // Park the sum until its write slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int r = 0; r < RING; r++) ring_r[r] <= '0;
    end else if (add_valid_r) begin
      ring_r[add_step_r] <= '{valid: 1'b1, write: !add_last_r, offset: add_offset_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid_r) ring_word_r[add_step_r] <= sum_word;
  end

  // Final words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
      o_end   <= 1'b0;
    end else begin
      o_valid <= add_valid_r && add_last_r;
      o_end   <= add_valid_r && add_last_r && add_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid_r && add_last_r) begin
      o_offset <= add_offset_r;
      for (int k = 0; k < ACQ_BINS; k++) o_energy[k] <= sum_word[k*ACQ_CELL_W+:ACQ_CELL_W];
    end
  end

`ifndef SYNTHESIS
  // Offsets of the last steps, to show a read never needs a pending write
  logic [OFFSET_W-1:0] recent_offset_r[WRITE_LAG+1];
  logic [ WRITE_LAG:0] recent_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      recent_valid_r <= '0;
    end else if (i_valid) begin
      recent_valid_r <= {recent_valid_r[WRITE_LAG-1:0], 1'b1};
      recent_offset_r[0] <= i_offset;
      for (int r = 1; r <= WRITE_LAG; r++) recent_offset_r[r] <= recent_offset_r[r-1];
    end
  end

  for (genvar r = 0; r <= WRITE_LAG; r++) begin : g_no_forward
    a_no_pending_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     read && recent_valid_r[r] |-> (recent_offset_r[r] != i_offset))
    else $error("snf_acq_accum: offset %0d read while its write is pending", i_offset);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_one_access
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(bank_we[b] && read && (read_bank == BANK_W'(b))))
    else $error("snf_acq_accum: read and write meet in bank %0d", b);
  end

  a_final_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   add_valid_r && !add_first_r |-> !$isunknown(
      old_word_r
  ))
  else $error("snf_acq_accum: X read from a bank");
`endif

endmodule
