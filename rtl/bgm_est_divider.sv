// Restoring divider, one quotient bit per clock.
module bgm_est_divider #(
    parameter int NUM_W = 38,
    parameter int DEN_W = 23
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_busy,   // assertions only
    output logic             o_done,
    output logic [NUM_W-1:0] o_quot    // floor(num / den), all ones for den = 0
);

  localparam int COUNT_W = $clog2(NUM_W + 1);

  // CONTROL
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic done_r;
  logic done_nxt;

  always_comb begin
    count_nxt = count_r;
    done_nxt  = 1'b0;
    if (i_start) begin
      count_nxt = COUNT_W'(NUM_W);
    end else if (count_r != '0) begin
      count_nxt = count_r - 1'b1;
      done_nxt  = (count_r == COUNT_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      count_r <= count_nxt;
      done_r  <= done_nxt;
    end
  end

  // DATAPATH
  logic [DEN_W-1:0] den_r;
  logic [DEN_W-1:0] rem_r;
  logic [NUM_W-1:0] quot_r;
  logic [DEN_W:0] trial;
  logic fits;

  assign trial = {rem_r, quot_r[NUM_W-1]};
  assign fits  = (trial >= {1'b0, den_r});

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      den_r  <= i_den;
      rem_r  <= '0;
      quot_r <= i_num;
    end else if (count_r != '0) begin
      rem_r  <= fits ? DEN_W'(trial - {1'b0, den_r}) : DEN_W'(trial);
      quot_r <= {quot_r[NUM_W-2:0], fits};
    end
  end

  assign o_busy = (count_r != '0);
  assign o_done = done_r;
  assign o_quot = quot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_start |-> !o_busy);

  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_busy && (den_r != '0) |-> rem_r < den_r);
`endif

endmodule
