// Top-level test of a netlist from unknown start values: reset check, then one frame against the model.
`timescale 1ns / 1ps

module tb_gate;

  localparam int unsigned MemWords    = 1 << 18;  // 4 MB of 16-byte words
  localparam int unsigned Latency     = 40;       // read and write response, cycles
  localparam int unsigned QueueDepth  = 16;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned WatchCycles = 64;       // cycles after reset with known control outputs
  localparam int unsigned MaxCycles   = 200000;

  localparam logic [11:0] RegCtrl      = 12'h008;
  localparam logic [11:0] RegStatus    = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegRingBase  = 12'h018;
  localparam logic [11:0] RegRingSize  = 12'h01C;
  localparam logic [11:0] RegRingRptr  = 12'h020;
  localparam logic [11:0] RegRingWptr  = 12'h024;

  // PORTS
  logic          clk = 1'b0;
  logic          rst_n;
  logic [11:0]   s_axil_awaddr;
  logic          s_axil_awvalid;
  logic          s_axil_awready;
  logic [31:0]   s_axil_wdata;
  logic [3:0]    s_axil_wstrb;
  logic          s_axil_wvalid;
  logic          s_axil_wready;
  logic [1:0]    s_axil_bresp;
  logic          s_axil_bvalid;
  logic          s_axil_bready;
  logic [11:0]   s_axil_araddr;
  logic          s_axil_arvalid;
  logic          s_axil_arready;
  logic [31:0]   s_axil_rdata;
  logic [1:0]    s_axil_rresp;
  logic          s_axil_rvalid;
  logic          s_axil_rready;
  logic [3:0]    m_axi_awid;
  logic [31:0]   m_axi_awaddr;
  logic [7:0]    m_axi_awlen;
  logic [2:0]    m_axi_awsize;
  logic [1:0]    m_axi_awburst;
  logic          m_axi_awlock;
  logic [3:0]    m_axi_awcache;
  logic [2:0]    m_axi_awprot;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic [127:0]  m_axi_wdata;
  logic [15:0]   m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic [3:0]    m_axi_bid;
  logic [1:0]    m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;
  logic [3:0]    m_axi_arid;
  logic [31:0]   m_axi_araddr;
  logic [7:0]    m_axi_arlen;
  logic [2:0]    m_axi_arsize;
  logic [1:0]    m_axi_arburst;
  logic          m_axi_arlock;
  logic [3:0]    m_axi_arcache;
  logic [2:0]    m_axi_arprot;
  logic          m_axi_arvalid;
  logic          m_axi_arready;
  logic [3:0]    m_axi_rid;
  logic [127:0]  m_axi_rdata;
  logic [1:0]    m_axi_rresp;
  logic          m_axi_rlast;
  logic          m_axi_rvalid;
  logic          m_axi_rready;
  logic          sh_out_valid;
  logic          sh_out_ready;
  logic [12:0]   sh_out_x;
  logic [12:0]   sh_out_y;
  logic [15:0]   sh_out_cov;
  logic [7:0]    sh_out_draw;
  logic [15:0]   sh_out_seq;
  logic          sh_out_front;
  logic [1023:0] sh_out_attr;
  logic          sh_ret_ready;
  logic          irq;

  always #5 clk = ~clk;

  mdr_rast u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (3'd0),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (3'd0),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awlock  (m_axi_awlock),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arlock  (m_axi_arlock),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .sh_out_valid  (sh_out_valid),
    .sh_out_ready  (sh_out_ready),
    .sh_out_x      (sh_out_x),
    .sh_out_y      (sh_out_y),
    .sh_out_cov    (sh_out_cov),
    .sh_out_draw   (sh_out_draw),
    .sh_out_seq    (sh_out_seq),
    .sh_out_front  (sh_out_front),
    .sh_out_attr   (sh_out_attr),
    .sh_ret_valid  (1'b0),
    .sh_ret_ready  (sh_ret_ready),
    .sh_ret_color  (128'd0),
    .sh_ret_kill   (16'd0),
    .irq_o         (irq)
  );

  // CONTROL OUTPUTS
  logic [12:0] control;
  assign control = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                    sh_out_valid, sh_ret_ready, irq};

  // MEMORY
  // The model drives its outputs at the falling edge and samples the block's outputs 1 ns
  // later, so that every handshake it records is the one of the next rising edge. This keeps
  // it clear of races with the cells of the netlist, which switch at the rising edge itself.
  logic [127:0] mem [MemWords];
  int unsigned  cycle;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int unsigned beats;
    int unsigned due;
  } burst_t;

  burst_t      reads[$];
  burst_t      writes[$];
  burst_t      responses[$];
  int unsigned read_beat;
  int unsigned write_beat;
  logic        write_seen;
  logic [31:0] write_addr;

  function automatic logic [127:0] merge(logic [127:0] old, logic [127:0] data, logic [15:0] strb);
    for (int b = 0; b < 16; b++) begin
      if (strb[b]) begin
        old[8*b+:8] = data[8*b+:8];
      end
    end
    return old;
  endfunction

  always @(negedge clk) begin
    cycle++;

    // DRIVE
    m_axi_arready = (reads.size() < QueueDepth);
    m_axi_awready = (writes.size() < QueueDepth);
    m_axi_wready  = (writes.size() > 0);
    m_axi_rvalid  = (reads.size() > 0) && (reads[0].due <= cycle);
    m_axi_rid     = m_axi_rvalid ? reads[0].id : 4'd0;
    m_axi_rresp   = 2'd0;
    m_axi_rlast   = m_axi_rvalid && (read_beat == reads[0].beats - 1);
    m_axi_rdata   = m_axi_rvalid ? mem[(reads[0].addr >> 4) + read_beat] : 128'd0;
    m_axi_bvalid  = (responses.size() > 0) && (responses[0].due <= cycle);
    m_axi_bid     = m_axi_bvalid ? responses[0].id : 4'd0;
    m_axi_bresp   = 2'd0;

    // SAMPLE
    #1;
    write_seen = 1'b0;
    if (m_axi_arvalid && m_axi_arready) begin
      reads.push_back('{id: m_axi_arid, addr: m_axi_araddr, beats: m_axi_arlen + 1,
                        due: cycle + Latency});
    end
    if (m_axi_rvalid && m_axi_rready) begin
      if (m_axi_rlast) begin
        void'(reads.pop_front());
        read_beat = 0;
      end else begin
        read_beat++;
      end
    end
    if (m_axi_awvalid && m_axi_awready) begin
      writes.push_back('{id: m_axi_awid, addr: m_axi_awaddr, beats: m_axi_awlen + 1, due: 0});
    end
    if (m_axi_wvalid && m_axi_wready) begin
      write_addr = writes[0].addr + 32'(16 * write_beat);
      mem[write_addr >> 4] = merge(mem[write_addr >> 4], m_axi_wdata, m_axi_wstrb);
      write_seen = 1'b1;
      if ((write_beat == writes[0].beats - 1) != m_axi_wlast) begin
        $error("wlast at beat %0d of a burst of %0d", write_beat, writes[0].beats);
      end
      if (m_axi_wlast) begin
        responses.push_back('{id: writes[0].id, addr: writes[0].addr, beats: 0,
                              due: cycle + Latency});
        void'(writes.pop_front());
        write_beat = 0;
      end else begin
        write_beat++;
      end
    end
    if (m_axi_bvalid && m_axi_bready) begin
      void'(responses.pop_front());
    end
    if (sh_out_valid) begin
      $error("quad on sh_out in a scene without external shading");
    end
  end

  // HOST
  task automatic lite_write(input logic [11:0] addr, input logic [31:0] data);
    logic aw_done = 1'b0;
    logic w_done  = 1'b0;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    while (!(aw_done && w_done)) begin
      #1;
      aw_done = aw_done || s_axil_awready;
      w_done  = w_done || s_axil_wready;
      @(negedge clk);
      s_axil_awvalid = !aw_done;
      s_axil_wvalid  = !w_done;
    end
    do begin
      #1;
      if (s_axil_bvalid && s_axil_bresp != 2'd0) begin
        $error("write of register %h answered %0d", addr, s_axil_bresp);
      end
      @(negedge clk);
    end while (!s_axil_bvalid);
  endtask

  task automatic lite_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    #1;
    while (!s_axil_arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    #1;
    while (!s_axil_rvalid) begin
      @(negedge clk);
      #1;
    end
    data = s_axil_rdata;
  endtask

  // TEST
  string       case_dir;
  int          run_file;
  logic [31:0] ring_base;
  logic [31:0] ring_size;
  logic [31:0] wptr;
  logic [31:0] fence_addr;
  logic [31:0] fence_value;
  logic [31:0] value;
  int unsigned fence_cycle;

  initial begin
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    sh_out_ready   = 1'b1;
    cycle          = 0;
    read_beat      = 0;
    write_beat     = 0;
    write_seen     = 1'b0;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "no +case=DIR");
    end
    run_file = $fopen({case_dir, "/run.txt"}, "r");
    if (run_file == 0 || $fscanf(run_file, "%h %h %h %h %h", ring_base, ring_size, wptr, fence_addr,
                                 fence_value) != 5) begin
      $fatal(1, "cannot read %s/run.txt", case_dir);
    end
    $fclose(run_file);
    for (int unsigned w = 0; w < MemWords; w++) begin
      mem[w] = '0;
    end
    $readmemh({case_dir, "/mem.hex"}, mem);

    // RESET FROM UNKNOWN VALUES
    // The reset falls before the first clock edge, so every register starts unknown.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      #1;
      if ($isunknown(control) || control != '0) begin
        $error("control outputs in reset: %b", control);
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    repeat (WatchCycles) begin
      @(negedge clk);
      #1;
      if ($isunknown(control)) begin
        $error("unknown control outputs after reset: %b", control);
      end
    end
    $display("reset from unknown values: every control output known");

    // ONE FRAME
    lite_write(RegRingBase, ring_base);
    lite_write(RegRingSize, ring_size);
    lite_write(RegRingRptr, 32'd0);
    lite_write(RegIrqEnable, 32'h3F);
    lite_write(RegCtrl, 32'd1);
    lite_write(RegRingWptr, wptr);

    fence_cycle = 0;
    while (fence_cycle == 0) begin
      @(negedge clk);
      #2;
      if (write_seen && (write_addr >> 4) == (fence_addr >> 4) &&
          mem[fence_addr >> 4][32*fence_addr[3:2]+:32] == fence_value) begin
        fence_cycle = cycle;
      end
      if (cycle > MaxCycles) begin
        $fatal(1, "fence %h at %h not written within %0d cycles", fence_value, fence_addr,
               MaxCycles);
      end
    end
    $display("fence written at cycle %0d", fence_cycle);
    repeat (48) @(negedge clk);

    // The pass-end bookkeeping can trail the fence write by a memory latency
    value = '1;
    for (int poll = 0; poll < 40 && value[6:0] != 7'd1; poll++) begin
      lite_read(RegStatus, value);
      repeat (50) @(negedge clk);
    end
    if (value[6:0] != 7'd1) begin
      $error("STATUS %h after the last fence, expected idle", value);
    end
    lite_read(RegIrqStatus, value);
    if (value[5:0] != 6'h21 || irq !== 1'b1) begin
      $error("IRQ_STATUS %h, irq_o %b, expected fence and pass end only", value, irq);
    end

    $writememh({case_dir, "/final.hex"}, mem);
    $display("frame done in %0d cycles", cycle);
    $finish;
  end

endmodule
