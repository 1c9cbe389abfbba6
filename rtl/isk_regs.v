// AXI4-Lite register file
`include "isk_defs.vh"

module isk_regs #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [`ISK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`ISK_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`ISK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`ISK_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // ring configuration and control
    output wire [`ISK_RINGS*`ISK_AXI_ADDR_W-1:0] cfg_sq_base,
    output wire [`ISK_RINGS*`ISK_AXI_ADDR_W-1:0] cfg_cq_base,
    output wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] cfg_size,
    output wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] cfg_prod,
    output wire [                `ISK_RINGS-1:0] cfg_level,
    output wire [              `ISK_RINGS*4-1:0] cfg_weight,
    output wire [              `ISK_RINGS*4-1:0] cfg_limit,
    output wire [                `ISK_RINGS-1:0] ctl_enable_set,
    output wire [                `ISK_RINGS-1:0] ctl_enable_clr,
    output wire [                `ISK_RINGS-1:0] ctl_abort,
    output wire [                `ISK_RINGS-1:0] ctl_idx_clear,
    output wire [                `ISK_RINGS-1:0] ring_long,
    output wire [         `ISK_LONG_LIMIT_W-1:0] long_limit,

    // ring status
    input wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] sts_fetch,
    input wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] sts_comp,
    input wire [              `ISK_RINGS*2-1:0] sts_state,
    input wire [              `ISK_RINGS*5-1:0] sts_inflight,
    input wire [                `ISK_RINGS-1:0] evt_cpl,
    input wire [                `ISK_RINGS-1:0] evt_cpl_error,
    input wire [                 `ISK_SLOT_W:0] long_used,

    // error records from isk_ring
    input wire                       evt_err_valid,
    input wire [     `ISK_ERR_W-1:0] evt_err_info,
    input wire [`ISK_AXI_ADDR_W-1:0] evt_err_addr,

    // context status and invalidate
    input  wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state,
    input  wire [              `ISK_CTXS-1:0] ctx_busy,
    output wire                               m_inval_valid,
    output wire [              `ISK_CTXS-1:0] m_inval_mask,
    input  wire [              `ISK_CTXS-1:0] inval_refused,

    // key unit, build F
    output wire        m_zeroize,
    output wire        m_key_err_clear,
    input  wire [31:0] key_valid,
    input  wire        key_busy,
    input  wire        key_msg_err,
    input  wire [ 2:0] key_err_reason,
    input  wire [ 7:0] key_err_count,
    input  wire [ 7:0] key_err_slot,

    // one level interrupt per ring
    output wire [`ISK_RINGS-1:0] irq
);

  localparam integer RINGS = `ISK_RINGS;
  localparam integer ADDR_W = `ISK_AXIL_ADDR_W;
  localparam integer DATA_W = `ISK_AXIL_DATA_W;
  localparam integer IDX_W = `ISK_RING_IDX_W;
  localparam integer BASE_W = `ISK_AXI_ADDR_W;
  localparam integer LIMIT_W = `ISK_LONG_LIMIT_W;
  localparam integer USED_W = `ISK_SLOT_W + 1;
  localparam FULL = (FULL_BUILD != 0);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] ST_STOPPED = 2'd0;
  localparam [1:0] ST_RUNNING = 2'd1;

  localparam [IDX_W-1:0] SIZE_MIN = 13'd2;
  localparam [IDX_W-1:0] SIZE_MAX = 13'd4096;
  localparam [LIMIT_W-1:0] LONG_LIMIT_MIN = 4'd1;

  // Global offsets
  localparam [ADDR_W-1:0] A_ID = 12'h000;
  localparam [ADDR_W-1:0] A_VERSION = 12'h004;
  localparam [ADDR_W-1:0] A_BUILD = 12'h008;
  localparam [ADDR_W-1:0] A_CTX_STATE = 12'h010;
  localparam [ADDR_W-1:0] A_CTX_BUSY = 12'h014;
  localparam [ADDR_W-1:0] A_CTX_INVAL = 12'h018;
  localparam [ADDR_W-1:0] A_CTX_REFUSED = 12'h01C;
  localparam [ADDR_W-1:0] A_IRQ_STATUS = 12'h020;
  localparam [ADDR_W-1:0] A_ERR_STATUS = 12'h030;
  localparam [ADDR_W-1:0] A_ERR_INFO = 12'h034;
  localparam [ADDR_W-1:0] A_ERR_ADDR_LO = 12'h038;
  localparam [ADDR_W-1:0] A_ERR_ADDR_HI = 12'h03C;
  localparam [ADDR_W-1:0] A_ERR_CTRL = 12'h040;
  localparam [ADDR_W-1:0] A_COAL_TICK = 12'h044;
  localparam [ADDR_W-1:0] A_LONG_LIMIT = 12'h048;
  localparam [ADDR_W-1:0] A_LONG_USED = 12'h04C;
  localparam [ADDR_W-1:0] A_KEY_VALID = 12'h050;
  localparam [ADDR_W-1:0] A_KEY_CTRL = 12'h054;
  localparam [ADDR_W-1:0] A_KEY_STATUS = 12'h058;

  // Ring offsets
  localparam [ADDR_W-1:0] RING_BASE = 12'h100;
  localparam [ADDR_W-1:0] RING_END = 12'h300;
  localparam [5:0] R_SQ_BASE_LO = 6'h00;
  localparam [5:0] R_SQ_BASE_HI = 6'h04;
  localparam [5:0] R_CQ_BASE_LO = 6'h08;
  localparam [5:0] R_CQ_BASE_HI = 6'h0C;
  localparam [5:0] R_SIZE = 6'h10;
  localparam [5:0] R_CTRL = 6'h14;
  localparam [5:0] R_PROD = 6'h18;
  localparam [5:0] R_FETCH = 6'h1C;
  localparam [5:0] R_COMP = 6'h20;
  localparam [5:0] R_STATUS = 6'h24;
  localparam [5:0] R_IRQ = 6'h28;
  localparam [5:0] R_IRQ_EN = 6'h2C;
  localparam [5:0] R_COAL = 6'h30;
  localparam [5:0] R_PENDING = 6'h34;

  // IRQ bits
  localparam integer IRQ_W = 3;
  localparam integer I_CPL = 0;
  localparam integer I_CPL_ERR = 1;
  localparam integer I_ERR = 2;

  // ERR_CTRL and KEY_CTRL bits
  localparam integer E_POP = 0;
  localparam integer E_CLEAR = 1;
  localparam integer K_ZEROIZE = 0;
  localparam integer K_CLEAR = 1;

  // CTRL fields
  localparam integer C_ENABLE = 0;
  localparam integer C_ABORT = 1;
  localparam integer C_LEVEL = 4;
  localparam integer C_LONG = 5;
  localparam integer C_WEIGHT = 8;
  localparam integer C_LIMIT = 12;

  localparam [DATA_W-1:0] ID_VALUE = 32'h4953_4B50;
  localparam [DATA_W-1:0] VERSION_VALUE = 32'h0001_0001;
  localparam [DATA_W-1:0] BUILD_VALUE = {
    3'd0, 5'd`ISK_CTXS, 3'd0, 5'd`ISK_SLOTS, 4'd0, 4'd`ISK_RINGS, 7'd0, FULL_BUILD != 0
  };

  integer r;

  // Ring registers
  reg [BASE_W-1:0] sq_base_reg[0:RINGS-1];
  reg [BASE_W-1:0] cq_base_reg[0:RINGS-1];
  reg [IDX_W-1:0] size_reg[0:RINGS-1];
  reg [IDX_W-1:0] prod_reg[0:RINGS-1];
  reg [3:0] weight_reg[0:RINGS-1];
  reg [3:0] limit_reg[0:RINGS-1];
  reg [RINGS-1:0] level_reg;
  reg [RINGS-1:0] long_reg;
  reg [IRQ_W-1:0] irq_reg[0:RINGS-1];
  reg [IRQ_W-1:0] irq_en_reg[0:RINGS-1];
  reg [LIMIT_W-1:0] long_limit_reg;

  // Bus state
  reg aw_full_reg;
  reg [ADDR_W-1:0] aw_addr_reg;
  reg w_full_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;
  reg awready_reg;
  reg wready_reg;
  reg arready_reg;
  reg rvalid_reg;
  reg [DATA_W-1:0] rdata_reg;

  // Handshakes
  wire aw_fire = s_axil_awvalid && awready_reg;
  wire w_fire = s_axil_wvalid && wready_reg;
  wire ar_fire = s_axil_arvalid && arready_reg;
  wire write_go = aw_full_reg && w_full_reg && (!bvalid_reg || s_axil_bready);
  wire b_fire = bvalid_reg && s_axil_bready;
  wire rvalid_next = ar_fire || (rvalid_reg && !s_axil_rready);

  // Decode the write
  wire [31:0] strb_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  wire write_ring = (aw_addr_reg >= RING_BASE) && (aw_addr_reg < RING_END);
  wire [`ISK_RING_W-1:0] write_index = aw_addr_reg[`ISK_RING_W+5:6] - RING_BASE[`ISK_RING_W+5:6];
  wire [5:0] write_offset = aw_addr_reg[5:0];

  // Merge strobed bytes into a register value
  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old;
    input [DATA_W-1:0] data;
    input [DATA_W-1:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  // Clamp a ring size
  function [IDX_W-1:0] clamp_size;
    input [IDX_W-1:0] value;
    begin
      if (value < SIZE_MIN) begin
        clamp_size = SIZE_MIN;
      end else if (value > SIZE_MAX) begin
        clamp_size = SIZE_MAX;
      end else begin
        clamp_size = value;
      end
    end
  endfunction

  // Merge the write into the addressed ring register
  reg [DATA_W-1:0] sq_lo_next;
  reg [DATA_W-1:0] sq_hi_next;
  reg [DATA_W-1:0] cq_lo_next;
  reg [DATA_W-1:0] cq_hi_next;
  reg [DATA_W-1:0] size_next;
  reg [DATA_W-1:0] prod_next;

  always @(*) begin
    sq_lo_next = merge(sq_base_reg[write_index][31:0], w_data_reg, strb_mask);
    sq_hi_next = merge(sq_base_reg[write_index][63:32], w_data_reg, strb_mask);
    cq_lo_next = merge(cq_base_reg[write_index][31:0], w_data_reg, strb_mask);
    cq_hi_next = merge(cq_base_reg[write_index][63:32], w_data_reg, strb_mask);
    size_next  = merge({19'd0, size_reg[write_index]}, w_data_reg, strb_mask);
    prod_next  = merge({19'd0, prod_reg[write_index]}, w_data_reg, strb_mask);
  end

  // Drop the byte address and the bits above each field
  wire unused_bits = &{
    1'b0,
    s_axil_awaddr[1:0],
    s_axil_araddr[1:0],
    sq_lo_next[5:0],
    cq_lo_next[3:0],
    size_next[DATA_W-1:IDX_W],
    prod_next[DATA_W-1:IDX_W]
  };

  // Coalescing, error log and key unit values
  wire [15:0] tick_value;
  wire [RINGS*32-1:0] coal_value;
  wire [RINGS*IDX_W-1:0] pending_value;
  wire [RINGS-1:0] cpl_set;
  wire [`ISK_ERR_W-1:0] err_info;
  wire [BASE_W-1:0] err_addr;
  wire [4:0] err_count;
  wire err_overflow;
  wire [15:0] err_lost;
  wire [DATA_W-1:0] key_valid_value;
  wire [DATA_W-1:0] key_status_value;

  // Read one ring register
  wire [ADDR_W-1:0] read_addr = {s_axil_araddr[ADDR_W-1:2], 2'b00};
  wire read_ring = (read_addr >= RING_BASE) && (read_addr < RING_END);
  wire [`ISK_RING_W-1:0] read_index = read_addr[`ISK_RING_W+5:6] - RING_BASE[`ISK_RING_W+5:6];
  reg [DATA_W-1:0] read_value;
  reg [DATA_W-1:0] ctrl_value;
  reg [1:0] read_state;

  always @(*) begin
    read_state = sts_state[read_index*2+:2];
    ctrl_value = {DATA_W{1'b0}};
    ctrl_value[C_ENABLE] = read_state == ST_RUNNING;
    ctrl_value[C_LEVEL] = level_reg[read_index];
    ctrl_value[C_LONG] = long_reg[read_index];
    ctrl_value[C_WEIGHT+:4] = weight_reg[read_index];
    ctrl_value[C_LIMIT+:4] = limit_reg[read_index];

    read_value = {DATA_W{1'b0}};
    if (read_ring) begin
      case (read_addr[5:0])
        R_SQ_BASE_LO: read_value = {sq_base_reg[read_index][31:6], 6'd0};
        R_SQ_BASE_HI: read_value = sq_base_reg[read_index][63:32];
        R_CQ_BASE_LO: read_value = {cq_base_reg[read_index][31:4], 4'd0};
        R_CQ_BASE_HI: read_value = cq_base_reg[read_index][63:32];
        R_SIZE:       read_value = {19'd0, size_reg[read_index]};
        R_CTRL:       read_value = ctrl_value;
        R_PROD:       read_value = {19'd0, prod_reg[read_index]};
        R_FETCH:      read_value = {19'd0, sts_fetch[read_index*IDX_W+:IDX_W]};
        R_COMP:       read_value = {19'd0, sts_comp[read_index*IDX_W+:IDX_W]};
        R_STATUS:     read_value = {19'd0, sts_inflight[read_index*5+:5], 6'd0, read_state};
        R_IRQ:        read_value = {29'd0, irq_reg[read_index]};
        R_IRQ_EN:     read_value = {29'd0, irq_en_reg[read_index]};
        R_COAL:       read_value = coal_value[read_index*32+:32];
        R_PENDING:    read_value = {19'd0, pending_value[read_index*IDX_W+:IDX_W]};
        default:      read_value = {DATA_W{1'b0}};
      endcase
    end else begin
      case (read_addr)
        A_ID:          read_value = ID_VALUE;
        A_VERSION:     read_value = VERSION_VALUE;
        A_BUILD:       read_value = BUILD_VALUE;
        A_CTX_STATE:   read_value = ctx_state;
        A_CTX_BUSY:    read_value = {16'd0, ctx_busy};
        A_CTX_REFUSED: read_value = {16'd0, inval_refused};
        A_IRQ_STATUS:  read_value = {24'd0, irq};
        A_ERR_STATUS:  read_value = {err_lost, 7'd0, err_overflow, 3'd0, err_count};
        A_ERR_INFO:    read_value = err_info;
        A_ERR_ADDR_LO: read_value = err_addr[31:0];
        A_ERR_ADDR_HI: read_value = err_addr[63:32];
        A_COAL_TICK:   read_value = {16'd0, tick_value};
        A_LONG_LIMIT:  read_value = {{(DATA_W - LIMIT_W) {1'b0}}, long_limit_reg};
        A_LONG_USED:   read_value = {{(DATA_W - USED_W) {1'b0}}, long_used};
        A_KEY_VALID:   read_value = key_valid_value;
        A_KEY_STATUS:  read_value = key_status_value;
        default:       read_value = {DATA_W{1'b0}};
      endcase
    end
  end

  // Bus handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      aw_addr_reg <= {ADDR_W{1'b0}};
      w_full_reg  <= 1'b0;
      w_data_reg  <= {DATA_W{1'b0}};
      w_strb_reg  <= 4'd0;
      bvalid_reg  <= 1'b0;
      awready_reg <= 1'b0;
      wready_reg  <= 1'b0;
      arready_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
      rdata_reg   <= {DATA_W{1'b0}};
    end else begin
      // Hold the write address and data
      if (aw_fire) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= {s_axil_awaddr[ADDR_W-1:2], 2'b00};
      end else if (write_go) begin
        aw_full_reg <= 1'b0;
      end

      if (w_fire) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end else if (write_go) begin
        w_full_reg <= 1'b0;
      end

      awready_reg <= !(aw_fire || (aw_full_reg && !write_go));
      wready_reg  <= !(w_fire || (w_full_reg && !write_go));

      // Respond to the write
      if (write_go) begin
        bvalid_reg <= 1'b1;
      end else if (b_fire) begin
        bvalid_reg <= 1'b0;
      end

      // Answer the read
      if (ar_fire) begin
        rdata_reg <= read_value;
      end
      rvalid_reg  <= rvalid_next;
      arready_reg <= !rvalid_next;
    end
  end

  // Register writes and events
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < RINGS; r = r + 1) begin
        sq_base_reg[r] <= {BASE_W{1'b0}};
        cq_base_reg[r] <= {BASE_W{1'b0}};
        size_reg[r]    <= SIZE_MIN;
        prod_reg[r]    <= {IDX_W{1'b0}};
        weight_reg[r]  <= 4'd0;
        limit_reg[r]   <= 4'd0;
        irq_reg[r]     <= {IRQ_W{1'b0}};
        irq_en_reg[r]  <= {IRQ_W{1'b0}};
      end
      level_reg <= {RINGS{1'b0}};
      long_reg  <= {RINGS{1'b0}};
    end else begin
      for (r = 0; r < RINGS; r = r + 1) begin
        // Clear interrupt bits written with one
        if (write_go && write_ring && (write_index == r[`ISK_RING_W-1:0]) && (write_offset == R_IRQ)) begin
          irq_reg[r] <= irq_reg[r] & ~(w_data_reg[IRQ_W-1:0] & strb_mask[IRQ_W-1:0]);
        end

        // Set interrupt bits on events; a set wins over a clear in the same cycle
        if (cpl_set[r]) begin
          irq_reg[r][I_CPL] <= 1'b1;
        end
        if (evt_cpl_error[r]) begin
          irq_reg[r][I_CPL_ERR] <= 1'b1;
        end
        if (evt_err_valid && (evt_err_info[`ISK_ERR_RING] == r[`ISK_RING_W-1:0])) begin
          irq_reg[r][I_ERR] <= 1'b1;
        end
      end

      // Write one ring register
      if (write_go && write_ring) begin
        case (write_offset)
          R_SQ_BASE_LO: begin
            if (idle(write_index)) begin
              sq_base_reg[write_index][31:6] <= sq_lo_next[31:6];
            end
          end
          R_SQ_BASE_HI: begin
            if (idle(write_index)) begin
              sq_base_reg[write_index][63:32] <= sq_hi_next;
            end
          end
          R_CQ_BASE_LO: begin
            if (idle(write_index)) begin
              cq_base_reg[write_index][31:4] <= cq_lo_next[31:4];
            end
          end
          R_CQ_BASE_HI: begin
            if (idle(write_index)) begin
              cq_base_reg[write_index][63:32] <= cq_hi_next;
            end
          end
          R_SIZE: begin
            if (idle(write_index)) begin
              size_reg[write_index] <= clamp_size(size_next[IDX_W-1:0]);
              prod_reg[write_index] <= {IDX_W{1'b0}};
            end
          end
          R_CTRL: begin
            if (w_strb_reg[0]) begin
              level_reg[write_index] <= w_data_reg[C_LEVEL];
              long_reg[write_index]  <= w_data_reg[C_LONG];
            end
            if (w_strb_reg[1]) begin
              weight_reg[write_index] <= w_data_reg[C_WEIGHT+:4];
              limit_reg[write_index]  <= w_data_reg[C_LIMIT+:4];
            end
          end
          R_PROD: begin
            prod_reg[write_index] <= prod_next[IDX_W-1:0];
          end
          R_IRQ_EN: begin
            if (w_strb_reg[0]) begin
              irq_en_reg[write_index] <= w_data_reg[IRQ_W-1:0];
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Check that a ring is stopped with nothing outstanding
  function idle;
    input [`ISK_RING_W-1:0] index;
    begin
      idle = (sts_state[index*2+:2] == ST_STOPPED) && (sts_inflight[index*5+:5] == 5'd0);
    end
  endfunction

  // Decode the global commands
  wire write_global = write_go && !write_ring;
  wire err_pop = write_global && (aw_addr_reg == A_ERR_CTRL) && w_strb_reg[0] && w_data_reg[E_POP];
  wire err_clear = write_global && (aw_addr_reg == A_ERR_CTRL) && w_strb_reg[0] &&
      w_data_reg[E_CLEAR];
  wire tick_write = write_global && (aw_addr_reg == A_COAL_TICK);
  wire [DATA_W-1:0] tick_next = merge({16'd0, tick_value}, w_data_reg, strb_mask);
  wire key_write = write_global && (aw_addr_reg == A_KEY_CTRL) && w_strb_reg[0];
  wire limit_write = write_global && (aw_addr_reg == A_LONG_LIMIT);
  wire inval_write = write_global && (aw_addr_reg == A_CTX_INVAL);
  wire [DATA_W-1:0] limit_next = merge(
      {{(DATA_W - LIMIT_W) {1'b0}}, long_limit_reg}, w_data_reg, strb_mask
  );

  // Decode CPL acknowledgements and COAL writes per ring
  wire [RINGS-1:0] cpl_ack;
  wire [RINGS-1:0] coal_write;
  wire [DATA_W-1:0] coal_next = merge(coal_value[write_index*32+:32], w_data_reg, strb_mask);
  wire unused_command_bits = &{1'b0, tick_next[DATA_W-1:16], limit_next[DATA_W-1:LIMIT_W]};

  // Store a long-slot limit of 0 as 1
  always @(posedge clk) begin
    if (!rst_n) begin
      long_limit_reg <= `ISK_LONG_LIMIT_RESET;
    end else if (limit_write) begin
      if (limit_next[LIMIT_W-1:0] == {LIMIT_W{1'b0}}) begin
        long_limit_reg <= LONG_LIMIT_MIN;
      end else begin
        long_limit_reg <= limit_next[LIMIT_W-1:0];
      end
    end
  end

  // Decode the writes and commands of each ring
  genvar ga;
  generate
    for (ga = 0; ga < RINGS; ga = ga + 1) begin : g_ring_write
      localparam [`ISK_RING_W-1:0] INDEX = ga;
      wire selected = write_go && write_ring && (write_index == ga);
      wire ctrl_write = selected && (write_offset == R_CTRL) && w_strb_reg[0];
      assign cpl_ack[ga] = selected && (write_offset == R_IRQ) && w_strb_reg[0] &&
          w_data_reg[I_CPL];
      assign coal_write[ga] = selected && (write_offset == R_COAL);
      assign ctl_enable_set[ga] = ctrl_write && w_data_reg[C_ENABLE];
      assign ctl_enable_clr[ga] = ctrl_write && !w_data_reg[C_ENABLE];
      assign ctl_abort[ga] = ctrl_write && w_data_reg[C_ABORT];
      assign ctl_idx_clear[ga] = selected && (write_offset == R_SIZE) && idle(INDEX);
    end
  endgenerate

  // Count completions toward CPL
  isk_regs_coal #(
      .RINGS(RINGS)
  ) u_coal (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick_wr_valid(tick_write),
      .tick_wr_value(tick_next[15:0]),
      .coal_wr_valid(coal_write),
      .coal_wr_value(coal_next),
      .cpl_event    (evt_cpl | evt_cpl_error),
      .cpl_ack      (cpl_ack),
      .tick_value   (tick_value),
      .coal_value   (coal_value),
      .pending_value(pending_value),
      .cpl_set      (cpl_set)
  );

  // Queue error records
  isk_regs_errlog u_errlog (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_push_valid(evt_err_valid),
      .s_push_info (evt_err_info),
      .s_push_addr (evt_err_addr),
      .pop         (err_pop),
      .clear       (err_clear),
      .head_info   (err_info),
      .head_addr   (err_addr),
      .count       (err_count),
      .overflow    (err_overflow),
      .lost        (err_lost)
  );

  // Key registers, zero and silent in build V
  assign key_valid_value = FULL ? key_valid : {DATA_W{1'b0}};
  assign key_status_value = FULL ? {
    8'd0, key_err_slot, key_err_count, 1'b0, key_err_reason, 2'd0, key_msg_err, key_busy
  } : {DATA_W{1'b0}};
  assign m_zeroize = FULL && key_write && w_data_reg[K_ZEROIZE];
  assign m_key_err_clear = FULL && key_write && w_data_reg[K_CLEAR];

  // Outputs
  genvar gr;
  generate
    for (gr = 0; gr < RINGS; gr = gr + 1) begin : g_ring
      assign cfg_sq_base[gr*BASE_W+:BASE_W] = sq_base_reg[gr];
      assign cfg_cq_base[gr*BASE_W+:BASE_W] = cq_base_reg[gr];
      assign cfg_size[gr*IDX_W+:IDX_W]      = size_reg[gr];
      assign cfg_prod[gr*IDX_W+:IDX_W]      = prod_reg[gr];
      assign cfg_weight[gr*4+:4]            = weight_reg[gr];
      assign cfg_limit[gr*4+:4]             = limit_reg[gr];
      assign irq[gr]                        = |(irq_reg[gr] & irq_en_reg[gr]);
    end
  endgenerate

  assign cfg_level      = level_reg;
  assign ring_long      = long_reg;
  assign long_limit     = long_limit_reg;
  assign m_inval_valid  = inval_write;
  assign m_inval_mask   = w_data_reg[`ISK_CTXS-1:0] & strb_mask[`ISK_CTXS-1:0];

  // Gate the readies with the reset itself, because a registered ready would stay high for the
  // first cycle of a reset.
  assign s_axil_awready = awready_reg && rst_n;
  assign s_axil_wready  = wready_reg && rst_n;
  assign s_axil_bresp   = RESP_OKAY;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_arready = arready_reg && rst_n;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = RESP_OKAY;
  assign s_axil_rvalid  = rvalid_reg;

endmodule
