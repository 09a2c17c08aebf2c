module lrp_cal_table
  import lrp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // load port
    input  logic                     i_load_start,
    input  logic                     i_wr_valid,
    input  tbl_wr_t                  i_wr,
    input  logic                     i_load_done,
    // swap control
    input  logic                     i_point_start,
    input  logic                     i_running,
    input  logic                     i_snap_idle,
    output logic                     o_shadow_ready,
    output logic                     o_start_bank,
    output logic    [           1:0] o_bank_new,
    // snapshot reads
    input  logic                     i_snap_rd,
    input  logic                     i_snap_bank,
    input  logic    [TBL_ADDR_W-1:0] i_snap_addr,
    output logic    [          31:0] o_snap_rdata,
    // factory results, on the active copy
    input  logic                     i_hold,
    input  logic                     i_fac_rd,
    input  logic                     i_fac_wr,
    input  logic    [TBL_ADDR_W-1:0] i_fac_addr,
    input  logic    [          31:0] i_fac_wdata,
    output logic    [          31:0] o_fac_rdata,
    // read-back
    input  logic                     i_rb_req,
    input  logic    [TBL_ADDR_W-1:0] i_rb_addr,
    input  logic                     i_rb_shadow,
    output logic                     o_rb_valid,
    output logic    [          31:0] o_rb_data
);

  localparam int TBL_DEPTH = 2 ** TBL_ADDR_W;

  // active copy and swap, the exchange itself waits while factory results are written
  logic active_r;
  logic shadow_ready_r;
  logic flip_pend_r;
  logic swap_at_start;
  logic swap_idle;
  logic swap;
  logic flip;

  assign swap_at_start = i_point_start && shadow_ready_r && !i_load_start;
  assign swap_idle = !i_running && !i_point_start && i_snap_idle && !i_hold && shadow_ready_r && !i_load_start;
  assign swap = swap_at_start || swap_idle;
  assign flip = !i_hold && (swap ^ flip_pend_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      shadow_ready_r <= 1'b0;
      flip_pend_r    <= 1'b0;
    end else begin
      if (flip) begin
        active_r <= !active_r;
      end
      if (i_hold) begin
        flip_pend_r <= flip_pend_r ^ swap;
      end else begin
        flip_pend_r <= 1'b0;
      end
      if (i_load_start || swap) begin
        shadow_ready_r <= 1'b0;
      end else if (i_load_done) begin
        shadow_ready_r <= 1'b1;
      end
    end
  end

  assign o_shadow_ready = shadow_ready_r;
  assign o_start_bank   = active_r ^ flip_pend_r ^ swap_at_start;

  // a copy enters a new table epoch when it becomes active or takes factory results
  for (genvar b = 0; b < 2; b++) begin : g_new
    assign o_bank_new[b] = (flip && (b != 0) != active_r) || (i_fac_wr && (b != 0) == active_r);
  end

  // pending read-back
  logic                  rb_pend_r;
  logic [TBL_ADDR_W-1:0] rb_addr_r;
  logic                  rb_shadow_r;
  logic                  rb_bank;
  logic                  rb_issue;

  assign rb_bank = rb_shadow_r ? !active_r : active_r;

  // port use per copy: load writes, then snapshot reads, then read-back
  logic [1:0]                 ram_en;
  logic [1:0]                 ram_we;
  logic [1:0][TBL_ADDR_W-1:0] ram_addr;
  logic [1:0][          31:0] ram_rdata;
  logic [1:0][          31:0] ram_wdata;
  logic [1:0]                 rb_hit;

  for (genvar b = 0; b < 2; b++) begin : g_copy
    logic load_wr;
    logic snap_rd;
    logic fac_use;

    assign load_wr   = i_wr_valid && (b != 0) != active_r;
    assign fac_use   = (i_fac_rd || i_fac_wr) && (b != 0) == active_r;
    assign snap_rd   = i_snap_rd && (b != 0) == i_snap_bank;
    assign rb_hit[b] = rb_pend_r && (b != 0) == rb_bank && !load_wr && !fac_use && !snap_rd;

    always_comb begin
      ram_en[b]    = load_wr || fac_use || snap_rd || rb_hit[b];
      ram_we[b]    = load_wr || (fac_use && i_fac_wr);
      ram_addr[b]  = load_wr ? i_wr.addr : fac_use ? i_fac_addr : snap_rd ? i_snap_addr : rb_addr_r;
      ram_wdata[b] = load_wr ? i_wr.data : i_fac_wdata;
    end

    lrp_ram_sp #(
        .DEPTH(TBL_DEPTH),
        .WIDTH(32)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(ram_wdata[b]),
        .o_rdata(ram_rdata[b])
    );
  end

  assign rb_issue = |rb_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_pend_r <= 1'b0;
    end else if (i_rb_req) begin
      rb_pend_r <= 1'b1;
    end else if (rb_issue) begin
      rb_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rb_req) begin
      rb_addr_r   <= i_rb_addr;
      rb_shadow_r <= i_rb_shadow;
    end
  end

  // read data two cycles after the access
  logic [1:0] snap_bank_r;
  logic [1:0] fac_bank_r;
  logic [1:0] rb_issue_r;
  logic [1:0] rb_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_issue_r <= '0;
      o_rb_valid <= 1'b0;
    end else begin
      rb_issue_r <= {rb_issue_r[0], rb_issue};
      o_rb_valid <= rb_issue_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    snap_bank_r <= {snap_bank_r[0], i_snap_bank};
    fac_bank_r  <= {fac_bank_r[0], active_r};
    rb_bank_r   <= {rb_bank_r[0], rb_bank};
    if (rb_issue_r[1]) begin
      o_rb_data <= ram_rdata[rb_bank_r[1]];
    end
  end

  assign o_snap_rdata = ram_rdata[snap_bank_r[1]];
  assign o_fac_rdata  = ram_rdata[fac_bank_r[1]];

`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_load_start, i_wr_valid, i_load_done, i_point_start, i_snap_rd, i_rb_req}
  ));

  a_no_write_when_ready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> !shadow_ready_r);

  a_write_in_image :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> i_wr.addr < TBL_ADDR_W'(TBL_WORDS));

  a_snapshot_not_overwritten :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid && i_snap_rd |-> i_snap_bank == active_r);

  a_no_load_while_flip_waits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> !flip_pend_r);

  a_factory_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_fac_rd || i_fac_wr |-> i_hold && !i_snap_rd);

  a_one_read_back :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rb_req |-> !rb_pend_r && rb_issue_r == '0);
`endif

endmodule
