// ============================================================================
// hx_fifo.v : synchronous valid/ready FIFO, flop or RAM storage
// ============================================================================
`default_nettype none

module hx_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter USE_RAM = 0
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH):0] count,
    output wire                   full,
    output wire                   empty
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = ADDR_W + 1;
  localparam [COUNT_W-1:0] COUNT_ONE = {{ADDR_W{1'b0}}, 1'b1};

  wire push;
  wire pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg               full_reg;
  reg               empty_reg;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + COUNT_ONE;
    end else if (pop && !push) begin
      count_next = count_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
      full_reg  <= 1'b0;
      empty_reg <= 1'b1;
    end else begin
      count_reg <= count_next;
      full_reg  <= count_next[ADDR_W];
      empty_reg <= (count_next == {COUNT_W{1'b0}});
    end
  end

  // No transfer is accepted or offered while in reset
  assign s_ready = !full_reg && !rst;
  assign count   = count_reg;
  assign full    = full_reg;
  assign empty   = empty_reg;

  generate
    if (USE_RAM == 0) begin : g_flops

      // ----------------------------------------------------------------------
      // Flop storage
      // ----------------------------------------------------------------------
      reg [ WIDTH-1:0] mem_reg    [0:DEPTH-1];
      reg [ADDR_W-1:0] wr_ptr_reg;
      reg [ADDR_W-1:0] rd_ptr_reg;

      always @(posedge clk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg <= {ADDR_W{1'b0}};
          rd_ptr_reg <= {ADDR_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
        end
      end

      assign m_valid = !empty_reg && !rst;
      assign m_data  = mem_reg[rd_ptr_reg];

    end else begin : g_ram

      // ----------------------------------------------------------------------
      // RAM storage
      // ----------------------------------------------------------------------
      // The single-port RAM holds pairs of entries, so one write every other
      // cycle and one read every other cycle keep up with a push and a pop
      // every cycle. Entries pass through the RAM only while it or a read is
      // busy. Otherwise they go straight to the output queue, which keeps the
      // latency and flags equal to the flop FIFO.
      localparam PAIR_DEPTH = DEPTH / 2;
      localparam PAIR_ADDR_W = ADDR_W - 1;
      localparam QUEUE_DEPTH = 8;
      localparam QUEUE_ADDR_W = 3;
      localparam QUEUE_COUNT_W = 4;
      localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = 4'd8;
      localparam [QUEUE_COUNT_W-1:0] QUEUE_READ_LIMIT = 4'd6;
      localparam [QUEUE_COUNT_W-1:0] QUEUE_PENDING_LIMIT = 4'd4;

      // Pair assembly
      reg                      hold_valid_reg;
      reg                      hold_valid_next;
      reg  [        WIDTH-1:0] hold_data_reg;
      reg  [        WIDTH-1:0] hold_data_next;

      // RAM pointers
      reg  [  PAIR_ADDR_W-1:0] ram_wr_ptr_reg;
      reg  [  PAIR_ADDR_W-1:0] ram_rd_ptr_reg;
      reg  [       ADDR_W-1:0] ram_count_reg;
      reg                      read_pending_reg;
      reg                      ram_write;
      reg                      ram_read;
      wire [      2*WIDTH-1:0] ram_rdata;

      // Output queue
      reg  [        WIDTH-1:0] queue_reg         [0:QUEUE_DEPTH-1];
      reg  [ QUEUE_ADDR_W-1:0] queue_head_reg;
      reg  [ QUEUE_ADDR_W-1:0] queue_tail_reg;
      reg  [QUEUE_COUNT_W-1:0] queue_count_reg;
      reg  [QUEUE_COUNT_W-1:0] queue_free;
      reg  [              1:0] queue_loads;
      reg  [        WIDTH-1:0] queue_load_first;
      reg  [        WIDTH-1:0] queue_load_second;

      wire                     bypass;

      assign bypass = (ram_count_reg == {ADDR_W{1'b0}}) && !read_pending_reg;

      // Routing of the cycle
      always @(*) begin
        hold_valid_next   = hold_valid_reg;
        hold_data_next    = hold_data_reg;
        ram_write         = 1'b0;
        queue_loads       = 2'd0;
        queue_load_first  = ram_rdata[WIDTH-1:0];
        queue_load_second = ram_rdata[2*WIDTH-1:WIDTH];
        queue_free        = QUEUE_FULL - queue_count_reg + {{(QUEUE_COUNT_W - 1) {1'b0}}, pop};

        if (read_pending_reg) begin
          queue_loads = 2'd2;
        end

        if (bypass) begin
          if (hold_valid_reg && push) begin
            if (queue_free >= 2) begin
              queue_loads       = 2'd2;
              queue_load_first  = hold_data_reg;
              queue_load_second = s_data;
              hold_valid_next   = 1'b0;
            end else if (queue_free == 1) begin
              queue_loads      = 2'd1;
              queue_load_first = hold_data_reg;
              hold_data_next   = s_data;
            end else begin
              ram_write       = 1'b1;
              hold_valid_next = 1'b0;
            end
          end else if (hold_valid_reg) begin
            if (queue_free != 0) begin
              queue_loads      = 2'd1;
              queue_load_first = hold_data_reg;
              hold_valid_next  = 1'b0;
            end
          end else if (push) begin
            if (queue_free != 0) begin
              queue_loads      = 2'd1;
              queue_load_first = s_data;
            end else begin
              hold_valid_next = 1'b1;
              hold_data_next  = s_data;
            end
          end
        end else if (push) begin
          if (hold_valid_reg) begin
            ram_write       = 1'b1;
            hold_valid_next = 1'b0;
          end else begin
            hold_valid_next = 1'b1;
            hold_data_next  = s_data;
          end
        end
      end

      // A read is issued only when the queue has room for it and for the
      // read already in flight, and never in a write cycle.
      always @(*) begin
        ram_read = 1'b0;
        if (!ram_write && ram_count_reg != {ADDR_W{1'b0}}) begin
          if (read_pending_reg) begin
            ram_read = (queue_count_reg <= QUEUE_PENDING_LIMIT);
          end else begin
            ram_read = (queue_count_reg <= QUEUE_READ_LIMIT);
          end
        end
      end

      hx_ram_sp #(
          .WIDTH(2 * WIDTH),
          .DEPTH(PAIR_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (ram_write || ram_read),
          .we   (ram_write),
          .addr (ram_write ? ram_wr_ptr_reg : ram_rd_ptr_reg),
          .wdata({s_data, hold_data_reg}),
          .rdata(ram_rdata)
      );

      // Pair and RAM state
      always @(posedge clk) begin
        if (rst) begin
          hold_valid_reg   <= 1'b0;
          ram_wr_ptr_reg   <= {PAIR_ADDR_W{1'b0}};
          ram_rd_ptr_reg   <= {PAIR_ADDR_W{1'b0}};
          ram_count_reg    <= {ADDR_W{1'b0}};
          read_pending_reg <= 1'b0;
        end else begin
          hold_valid_reg   <= hold_valid_next;
          read_pending_reg <= ram_read;
          if (ram_write) begin
            ram_wr_ptr_reg <= ram_wr_ptr_reg + 1'b1;
            ram_count_reg  <= ram_count_reg + 1'b1;
          end else if (ram_read) begin
            ram_rd_ptr_reg <= ram_rd_ptr_reg + 1'b1;
            ram_count_reg  <= ram_count_reg - 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        hold_data_reg <= hold_data_next;
      end

      // Output queue
      always @(posedge clk) begin
        if (queue_loads != 2'd0) begin
          queue_reg[queue_tail_reg] <= queue_load_first;
        end
        if (queue_loads == 2'd2) begin
          queue_reg[queue_tail_reg+1'b1] <= queue_load_second;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          queue_head_reg  <= {QUEUE_ADDR_W{1'b0}};
          queue_tail_reg  <= {QUEUE_ADDR_W{1'b0}};
          queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
        end else begin
          queue_tail_reg <= queue_tail_reg + {{(QUEUE_ADDR_W - 2) {1'b0}}, queue_loads};
          queue_count_reg <= queue_count_reg + {{(QUEUE_COUNT_W - 2) {1'b0}}, queue_loads} -
              {{(QUEUE_COUNT_W - 1) {1'b0}}, pop};
          if (pop) begin
            queue_head_reg <= queue_head_reg + 1'b1;
          end
        end
      end

      assign m_valid = (queue_count_reg != {QUEUE_COUNT_W{1'b0}}) && !rst;
      assign m_data  = queue_reg[queue_head_reg];

    end
  endgenerate

endmodule

`default_nettype wire
