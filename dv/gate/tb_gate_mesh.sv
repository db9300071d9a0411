// Gate-level smoke test of the 2x2 mesh
`timescale 1ns / 1ps
`include "ynk_defs.vh"

module tb_gate_mesh;

  parameter int DATA_WIDTH = 64;
  parameter int ADDR_WIDTH = 40;
  parameter int XNI_ENTRIES = 8;
  parameter int RESET_CYCLES = 1;
  parameter int WAIT_CYCLES = 3000;
  parameter int IDLE_CYCLES = 50;

  localparam int MESH_X = 2;
  localparam int MESH_Y = 2;
  localparam int TILES = MESH_X * MESH_Y;
  localparam int ID_W = `YNK_AXI_ID_WIDTH;
  localparam int XID_W = $clog2(XNI_ENTRIES);
  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int SIZE = $clog2(STRB_W);
  localparam int BEATS = 64 / STRB_W;
  localparam int WORDS = 512;
  localparam int TID_W = `YNK_TID_W;
  localparam int TILE_W = `YNK_TILE_W;
  localparam int TUSER_W = `YNK_TUSER_W;

  // One line of controller 0 in the region of tile 0
  localparam [ADDR_WIDTH-1:0] LINE_ADDR = 40'h10_0080;
  localparam [ID_W-1:0] WRITE_ID = 1;
  localparam [ID_W-1:0] READ_ID = 0;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  // Tile AXI slave ports
  reg [TILES-1:0] s_axi_awvalid = '0;
  reg [TILES*ADDR_WIDTH-1:0] s_axi_awaddr = '0;
  reg [TILES*ID_W-1:0] s_axi_awid = '0;
  reg [TILES*8-1:0] s_axi_awlen = '0;
  reg [TILES*3-1:0] s_axi_awsize = '0;
  reg [TILES*2-1:0] s_axi_awburst = '0;
  reg [TILES-1:0] s_axi_wvalid = '0;
  reg [TILES*DATA_WIDTH-1:0] s_axi_wdata = '0;
  reg [TILES*STRB_W-1:0] s_axi_wstrb = '0;
  reg [TILES-1:0] s_axi_wlast = '0;
  reg [TILES-1:0] s_axi_bready = '0;
  reg [TILES-1:0] s_axi_arvalid = '0;
  reg [TILES*ADDR_WIDTH-1:0] s_axi_araddr = '0;
  reg [TILES*ID_W-1:0] s_axi_arid = '0;
  reg [TILES*8-1:0] s_axi_arlen = '0;
  reg [TILES*3-1:0] s_axi_arsize = '0;
  reg [TILES*2-1:0] s_axi_arburst = '0;
  reg [TILES-1:0] s_axi_rready = '0;
  wire [TILES-1:0] s_axi_awready;
  wire [TILES-1:0] s_axi_wready;
  wire [TILES-1:0] s_axi_bvalid;
  wire [TILES*ID_W-1:0] s_axi_bid;
  wire [TILES*2-1:0] s_axi_bresp;
  wire [TILES-1:0] s_axi_arready;
  wire [TILES-1:0] s_axi_rvalid;
  wire [TILES*ID_W-1:0] s_axi_rid;
  wire [TILES*DATA_WIDTH-1:0] s_axi_rdata;
  wire [TILES*2-1:0] s_axi_rresp;
  wire [TILES-1:0] s_axi_rlast;

  // Coherence streams, idle
  wire [TILES-1:0] s_creq_tready;
  wire [TILES-1:0] s_csnp_tready;
  wire [TILES-1:0] s_crsp_tready;
  wire [TILES-1:0] m_creq_tvalid;
  wire [TILES-1:0] m_csnp_tvalid;
  wire [TILES-1:0] m_crsp_tvalid;
  wire [TILES-1:0] m_creq_tlast;
  wire [TILES-1:0] m_csnp_tlast;
  wire [TILES-1:0] m_crsp_tlast;

  // Controller AXI master ports
  wire [MESH_Y-1:0] m_axi_awvalid;
  reg [MESH_Y-1:0] m_axi_awready = '0;
  wire [MESH_Y*XID_W-1:0] m_axi_awid;
  wire [MESH_Y*ADDR_WIDTH-1:0] m_axi_awaddr;
  wire [MESH_Y*8-1:0] m_axi_awlen;
  wire [MESH_Y-1:0] m_axi_wvalid;
  reg [MESH_Y-1:0] m_axi_wready = '0;
  wire [MESH_Y*DATA_WIDTH-1:0] m_axi_wdata;
  wire [MESH_Y*STRB_W-1:0] m_axi_wstrb;
  wire [MESH_Y-1:0] m_axi_wlast;
  reg [MESH_Y-1:0] m_axi_bvalid = '0;
  wire [MESH_Y-1:0] m_axi_bready;
  reg [MESH_Y*XID_W-1:0] m_axi_bid = '0;
  wire [MESH_Y-1:0] m_axi_arvalid;
  reg [MESH_Y-1:0] m_axi_arready = '0;
  wire [MESH_Y*XID_W-1:0] m_axi_arid;
  wire [MESH_Y*ADDR_WIDTH-1:0] m_axi_araddr;
  wire [MESH_Y*8-1:0] m_axi_arlen;
  reg [MESH_Y-1:0] m_axi_rvalid = '0;
  wire [MESH_Y-1:0] m_axi_rready;
  reg [MESH_Y*XID_W-1:0] m_axi_rid = '0;
  reg [MESH_Y*DATA_WIDTH-1:0] m_axi_rdata = '0;
  reg [MESH_Y-1:0] m_axi_rlast = '0;

  // APB and interrupt
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  ynk_noc_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_rst_n    ({TILES{1'b1}}),
      .ctrl_rst_n    ({MESH_Y{1'b1}}),
      .fuse_disable  ({TILES{1'b0}}),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  ({TILES{1'b0}}),
      .s_axi_awcache ({TILES * 4{1'b0}}),
      .s_axi_awprot  ({TILES * 3{1'b0}}),
      .s_axi_awqos   ({TILES * 4{1'b0}}),
      .s_axi_awregion({TILES * 4{1'b0}}),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  ({TILES{1'b0}}),
      .s_axi_arcache ({TILES * 4{1'b0}}),
      .s_axi_arprot  ({TILES * 3{1'b0}}),
      .s_axi_arqos   ({TILES * 4{1'b0}}),
      .s_axi_arregion({TILES * 4{1'b0}}),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_creq_tvalid ({TILES{1'b0}}),
      .s_creq_tready (s_creq_tready),
      .s_creq_tdata  ({TILES * DATA_WIDTH{1'b0}}),
      .s_creq_tkeep  ({TILES * STRB_W{1'b0}}),
      .s_creq_tlast  ({TILES{1'b0}}),
      .s_creq_tid    ({TILES * TID_W{1'b0}}),
      .s_creq_tdest  ({TILES * TILE_W{1'b0}}),
      .s_creq_tuser  ({TILES * TUSER_W{1'b0}}),
      .m_creq_tvalid (m_creq_tvalid),
      .m_creq_tready ({TILES{1'b1}}),
      .m_creq_tdata  (),
      .m_creq_tkeep  (),
      .m_creq_tlast  (m_creq_tlast),
      .m_creq_tid    (),
      .m_creq_tdest  (),
      .m_creq_tuser  (),
      .s_csnp_tvalid ({TILES{1'b0}}),
      .s_csnp_tready (s_csnp_tready),
      .s_csnp_tdata  ({TILES * DATA_WIDTH{1'b0}}),
      .s_csnp_tkeep  ({TILES * STRB_W{1'b0}}),
      .s_csnp_tlast  ({TILES{1'b0}}),
      .s_csnp_tid    ({TILES * TID_W{1'b0}}),
      .s_csnp_tdest  ({TILES * TILE_W{1'b0}}),
      .s_csnp_tuser  ({TILES * TUSER_W{1'b0}}),
      .m_csnp_tvalid (m_csnp_tvalid),
      .m_csnp_tready ({TILES{1'b1}}),
      .m_csnp_tdata  (),
      .m_csnp_tkeep  (),
      .m_csnp_tlast  (m_csnp_tlast),
      .m_csnp_tid    (),
      .m_csnp_tdest  (),
      .m_csnp_tuser  (),
      .s_crsp_tvalid ({TILES{1'b0}}),
      .s_crsp_tready (s_crsp_tready),
      .s_crsp_tdata  ({TILES * DATA_WIDTH{1'b0}}),
      .s_crsp_tkeep  ({TILES * STRB_W{1'b0}}),
      .s_crsp_tlast  ({TILES{1'b0}}),
      .s_crsp_tid    ({TILES * TID_W{1'b0}}),
      .s_crsp_tdest  ({TILES * TILE_W{1'b0}}),
      .s_crsp_tuser  ({TILES * TUSER_W{1'b0}}),
      .m_crsp_tvalid (m_crsp_tvalid),
      .m_crsp_tready ({TILES{1'b1}}),
      .m_crsp_tdata  (),
      .m_crsp_tkeep  (),
      .m_crsp_tlast  (m_crsp_tlast),
      .m_crsp_tid    (),
      .m_crsp_tdest  (),
      .m_crsp_tuser  (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awlock  (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awqos   (),
      .m_axi_awregion(),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   ({MESH_Y * 2{1'b0}}),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arlock  (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arqos   (),
      .m_axi_arregion(),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   ({MESH_Y * 2{1'b0}}),
      .m_axi_rlast   (m_axi_rlast),
      .s_apb_psel    (1'b0),
      .s_apb_penable (1'b0),
      .s_apb_pwrite  (1'b0),
      .s_apb_paddr   ({`YNK_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata  (32'd0),
      .s_apb_pstrb   (4'd0),
      .s_apb_pprot   (3'd0),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq)
  );

  // Gather the control outputs
  wire [TILES*11+MESH_Y*6+3-1:0] control = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_creq_tready,
    s_csnp_tready,
    s_crsp_tready,
    m_creq_tvalid,
    m_csnp_tvalid,
    m_crsp_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_wlast & m_axi_wvalid,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };
  wire [TILES*5+MESH_Y*3-1:0] valids = {
    s_axi_bvalid,
    s_axi_rvalid,
    m_creq_tvalid,
    m_csnp_tvalid,
    m_crsp_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_arvalid
  };

  `include "ynk_gate_check.svh"

  // Controller memories, one word per beat
  reg [DATA_WIDTH-1:0] memory[0:MESH_Y*WORDS-1];
  initial for (int word = 0; word < MESH_Y * WORDS; word++) memory[word] = '0;

  // Serve each controller port as an AXI slave, one burst of each kind at a time
  for (genvar ctrl = 0; ctrl < MESH_Y; ctrl++) begin : g_ctrl
    initial begin : writes
      reg [ADDR_WIDTH-1:0] addr;
      reg [XID_W-1:0] id;
      forever begin
        // Accept an address
        @(negedge clk);
        m_axi_awready[ctrl] = 1'b1;
        do begin
          #0.5;
          if (m_axi_awvalid[ctrl] === 1'b1) break;
          @(negedge clk);
        end while (1);
        addr = m_axi_awaddr[ctrl*ADDR_WIDTH+:ADDR_WIDTH];
        id = m_axi_awid[ctrl*XID_W+:XID_W];
        $display("gate: controller %0d write at %h, id %0d, %0d beats", ctrl, addr, id,
                 m_axi_awlen[ctrl*8+:8] + 1);
        @(negedge clk);
        m_axi_awready[ctrl] = 1'b0;

        // Store the data beats
        m_axi_wready[ctrl] = 1'b1;
        do begin
          #0.5;
          if (m_axi_wvalid[ctrl] === 1'b1) begin
            for (int lane = 0; lane < STRB_W; lane++)
              if (m_axi_wstrb[ctrl*STRB_W+lane])
                memory[ctrl*WORDS+addr[SIZE+:9]][lane*8+:8] =
                    m_axi_wdata[ctrl*DATA_WIDTH+lane*8+:8];
            addr = addr + STRB_W;
            if (m_axi_wlast[ctrl] === 1'b1) break;
          end
          @(negedge clk);
        end while (1);
        @(negedge clk);
        m_axi_wready[ctrl] = 1'b0;

        // Respond
        m_axi_bvalid[ctrl] = 1'b1;
        m_axi_bid[ctrl*XID_W+:XID_W] = id;
        do begin
          #0.5;
          if (m_axi_bready[ctrl] === 1'b1) break;
          @(negedge clk);
        end while (1);
        @(negedge clk);
        m_axi_bvalid[ctrl] = 1'b0;
      end
    end

    initial begin : reads
      reg [ADDR_WIDTH-1:0] addr;
      reg [XID_W-1:0] id;
      integer beats;
      forever begin
        // Accept an address
        @(negedge clk);
        m_axi_arready[ctrl] = 1'b1;
        do begin
          #0.5;
          if (m_axi_arvalid[ctrl] === 1'b1) break;
          @(negedge clk);
        end while (1);
        addr = m_axi_araddr[ctrl*ADDR_WIDTH+:ADDR_WIDTH];
        id = m_axi_arid[ctrl*XID_W+:XID_W];
        beats = m_axi_arlen[ctrl*8+:8] + 1;
        $display("gate: controller %0d read at %h, id %0d, %0d beats", ctrl, addr, id, beats);
        @(negedge clk);
        m_axi_arready[ctrl] = 1'b0;

        // Return the data beats
        for (int beat = 0; beat < beats; beat++) begin
          m_axi_rvalid[ctrl] = 1'b1;
          m_axi_rid[ctrl*XID_W+:XID_W] = id;
          m_axi_rdata[ctrl*DATA_WIDTH+:DATA_WIDTH] = memory[ctrl*WORDS+addr[SIZE+:9]];
          m_axi_rlast[ctrl] = beat == beats - 1;
          do begin
            #0.5;
            if (m_axi_rready[ctrl] === 1'b1) break;
            @(negedge clk);
          end while (1);
          @(negedge clk);
          addr = addr + STRB_W;
        end
        m_axi_rvalid[ctrl] = 1'b0;
        m_axi_rlast[ctrl]  = 1'b0;
      end
    end
  end

  // Wait for the other side of a tile 0 handshake, sampled before the edge
  // that takes it, and return at the next falling edge
  reg [ID_W-1:0] got_id;
  reg [1:0] got_resp;
  reg [DATA_WIDTH-1:0] got_data;
  reg got_last;
  task automatic wait_handshake(input string name);
    integer waited;
    reg ready;
    waited = 0;
    do begin
      #0.5;
      if (name == "AW") ready = s_axi_awready[0];
      else if (name == "W") ready = s_axi_wready[0];
      else if (name == "B") ready = s_axi_bvalid[0];
      else if (name == "AR") ready = s_axi_arready[0];
      else ready = s_axi_rvalid[0];
      if (ready === 1'b1) begin
        got_id = (name == "B") ? s_axi_bid[0+:ID_W] : s_axi_rid[0+:ID_W];
        got_resp = (name == "B") ? s_axi_bresp[0+:2] : s_axi_rresp[0+:2];
        got_data = s_axi_rdata[0+:DATA_WIDTH];
        got_last = s_axi_rlast[0];
        break;
      end
      @(negedge clk);
      waited = waited + 1;
    end while (waited < WAIT_CYCLES);
    if (waited >= WAIT_CYCLES) fail($sformatf("no %0s handshake in %0d cycles", name, WAIT_CYCLES));
    @(negedge clk);
  endtask

  function automatic [DATA_WIDTH-1:0] pattern(input [15:0] beat);
    pattern = {DATA_WIDTH / 16{16'ha5c3 ^ beat[15:0]}} ^ {DATA_WIDTH / 32{beat[7:0], 24'h5a0f1e}};
  endfunction

  initial begin
    $display("gate: ynk_noc_top 2x2 netlist from X, %0d reset cycles", RESET_CYCLES);

    // Confirm that the flops start unknown
    #0.5;
    if (^control !== 1'bx) fail("control outputs are known before the first clock edge");

    // Hold reset, then check the outputs in the last reset cycle
    hold_reset();
    if (valids !== '0) fail($sformatf("a valid output is %b in reset", valids));
    release_reset();

    // Write one line from tile 0
    $display("gate: tile 0 writes %0d beats at %h", BEATS, LINE_ADDR);
    s_axi_awvalid[0] = 1'b1;
    s_axi_awaddr[0+:ADDR_WIDTH] = LINE_ADDR;
    s_axi_awid[0+:ID_W] = WRITE_ID;
    s_axi_awlen[0+:8] = BEATS - 1;
    s_axi_awsize[0+:3] = SIZE;
    s_axi_awburst[0+:2] = `YNK_BURST_INCR;
    wait_handshake("AW");
    s_axi_awvalid[0] = 1'b0;
    for (int beat = 0; beat < BEATS; beat++) begin
      s_axi_wvalid[0] = 1'b1;
      s_axi_wdata[0+:DATA_WIDTH] = pattern(beat);
      s_axi_wstrb[0+:STRB_W] = '1;
      s_axi_wlast[0] = beat == BEATS - 1;
      wait_handshake("W");
    end
    s_axi_wvalid[0] = 1'b0;
    s_axi_wlast[0]  = 1'b0;

    // Take the write response
    s_axi_bready[0] = 1'b1;
    wait_handshake("B");
    s_axi_bready[0] = 1'b0;
    if (got_id !== WRITE_ID || got_resp !== `YNK_RESP_OKAY)
      fail($sformatf("B id %h resp %b", got_id, got_resp));
    $display("gate: tile 0 write response at cycle %0d", cycle);

    // Read the line back
    s_axi_arvalid[0] = 1'b1;
    s_axi_araddr[0+:ADDR_WIDTH] = LINE_ADDR;
    s_axi_arid[0+:ID_W] = READ_ID;
    s_axi_arlen[0+:8] = BEATS - 1;
    s_axi_arsize[0+:3] = SIZE;
    s_axi_arburst[0+:2] = `YNK_BURST_INCR;
    wait_handshake("AR");
    s_axi_arvalid[0] = 1'b0;
    for (int beat = 0; beat < BEATS; beat++) begin
      s_axi_rready[0] = 1'b1;
      wait_handshake("R");
      if (got_data !== pattern(beat) || got_id !== READ_ID || got_resp !== `YNK_RESP_OKAY ||
          got_last !== (beat == BEATS - 1))
        fail($sformatf("R beat %0d data %h id %h resp %b last %b, expected data %h", beat,
                       got_data, got_id, got_resp, got_last, pattern(beat)));
    end
    s_axi_rready[0] = 1'b0;
    $display("gate: tile 0 read %0d beats back by cycle %0d", BEATS, cycle);

    // Idle, then report
    repeat (IDLE_CYCLES) @(negedge clk);
    #0.5;
    if (valids !== '0) fail($sformatf("a valid output is %b after the test", valids));
    finish_test();
  end

endmodule
