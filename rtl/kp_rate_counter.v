// Running count of one interval and its copy latched at PPS
//
// A latch copies the running count and restarts it with the increment of the
// same edge, which belongs to the new interval. A single-step count splits into
// two halves with an all-ones flag for the low half, so no path holds a
// full-width carry. A wider increment takes one add with the carry as the
// saturation flag.
module kp_rate_counter #(
    parameter WIDTH    = 32,
    parameter INC_W    = 1,
    parameter SATURATE = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [INC_W-1:0] inc,
    input  wire             latch,
    output wire [WIDTH-1:0] running,
    output wire [WIDTH-1:0] latched
);

  localparam LOW_W = WIDTH / 2;
  localparam HIGH_W = WIDTH - LOW_W;
  localparam [LOW_W-1:0] LOW_ONE = 1;
  localparam [HIGH_W-1:0] HIGH_ONE = 1;
  localparam [LOW_W-1:0] LOW_LAST = {{(LOW_W - 1) {1'b1}}, 1'b0};
  localparam [HIGH_W-1:0] HIGH_LAST = {{(HIGH_W - 1) {1'b1}}, 1'b0};

  reg [WIDTH-1:0] running_reg;
  reg [WIDTH-1:0] latched_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      latched_reg <= {WIDTH{1'b0}};
    end else if (latch) begin
      latched_reg <= running_reg;
    end
  end

  generate
    if (INC_W == 1) begin : g_step
      reg  low_full_reg;
      reg  high_full_reg;
      wire stuck = (SATURATE != 0) && low_full_reg && high_full_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          running_reg   <= {WIDTH{1'b0}};
          low_full_reg  <= 1'b0;
          high_full_reg <= 1'b0;
        end else if (latch) begin
          running_reg   <= {{(WIDTH - 1) {1'b0}}, inc};
          low_full_reg  <= 1'b0;
          high_full_reg <= 1'b0;
        end else if (inc[0] && !stuck) begin
          running_reg[LOW_W-1:0] <= running_reg[LOW_W-1:0] + LOW_ONE;
          low_full_reg <= running_reg[LOW_W-1:0] == LOW_LAST;
          if (low_full_reg) begin
            running_reg[WIDTH-1:LOW_W] <= running_reg[WIDTH-1:LOW_W] + HIGH_ONE;
            high_full_reg <= running_reg[WIDTH-1:LOW_W] == HIGH_LAST;
          end
        end
      end
    end else begin : g_add
      localparam SUM_W = ((WIDTH > INC_W) ? WIDTH : INC_W) + 1;
      reg [SUM_W-1:0] start;
      reg [SUM_W-1:0] sum;
      reg [WIDTH-1:0] next;

      always @(*) begin
        start = {SUM_W{1'b0}};
        start[INC_W-1:0] = inc;
        sum = {SUM_W{1'b0}};
        sum[WIDTH-1:0] = running_reg;
        sum = (latch ? {SUM_W{1'b0}} : sum) + start;
        next = sum[WIDTH-1:0];
        if ((SATURATE != 0) && (sum[SUM_W-1:WIDTH] != {(SUM_W - WIDTH) {1'b0}})) begin
          next = {WIDTH{1'b1}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          running_reg <= {WIDTH{1'b0}};
        end else begin
          running_reg <= next;
        end
      end
    end
  endgenerate

  assign running = running_reg;
  assign latched = latched_reg;

endmodule
