// Running count of one interval and its copy latched at PPS
//
// A latch copies the running count and restarts it with the increment of the
// same edge, which belongs to the new interval. A single-step count runs in
// segments of at most 12 bits, each with a registered flag that says it is all
// ones, so a step carries through at most one segment. A wider increment
// takes one add with the carry as the saturation flag.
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

  localparam SEGMENT_MAX_W = 12;
  localparam NUM_SEGMENTS = (WIDTH + SEGMENT_MAX_W - 1) / SEGMENT_MAX_W;
  localparam SEGMENT_W = WIDTH / NUM_SEGMENTS;

  wire [WIDTH-1:0] running_value;
  reg  [WIDTH-1:0] latched_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      latched_reg <= {WIDTH{1'b0}};
    end else if (latch) begin
      latched_reg <= running_value;
    end
  end

  generate
    if (INC_W == 1) begin : g_step
      wire [NUM_SEGMENTS:0] carry;
      wire                  stuck = (SATURATE != 0) && carry[NUM_SEGMENTS];
      wire                  step = inc[0] && !stuck;
      genvar segment;

      assign carry[0] = 1'b1;

      for (segment = 0; segment < NUM_SEGMENTS; segment = segment + 1) begin : g_segment
        // The top segment takes the bits left over
        localparam LSB = segment * SEGMENT_W;
        localparam PART_W = (segment == NUM_SEGMENTS - 1) ? WIDTH - LSB : SEGMENT_W;
        localparam [PART_W-1:0] PART_ONE = 1;
        localparam [PART_W-1:0] PART_LAST = {{(PART_W - 1) {1'b1}}, 1'b0};

        reg [PART_W-1:0] part_reg;
        reg full_reg;
        wire [PART_W-1:0] restart;

        assign restart = (segment == 0) ? {{(PART_W - 1) {1'b0}}, inc[0]} : {PART_W{1'b0}};

        always @(posedge clk) begin
          if (!rst_n) begin
            part_reg <= {PART_W{1'b0}};
            full_reg <= 1'b0;
          end else if (latch) begin
            part_reg <= restart;
            full_reg <= 1'b0;
          end else if (step && carry[segment]) begin
            part_reg <= part_reg + PART_ONE;
            full_reg <= part_reg == PART_LAST;
          end
        end

        assign running_value[LSB+:PART_W] = part_reg;
        assign carry[segment+1] = carry[segment] && full_reg;
      end
    end else begin : g_add
      localparam SUM_W = ((WIDTH > INC_W) ? WIDTH : INC_W) + 1;
      reg [SUM_W-1:0] start;
      reg [SUM_W-1:0] sum;
      reg [WIDTH-1:0] next;
      reg [WIDTH-1:0] running_reg;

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

      assign running_value = running_reg;
    end
  endgenerate

  assign running = running_value;
  assign latched = latched_reg;

endmodule
