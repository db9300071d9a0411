// AXI4-Stream and APB4 bus-functional models

// Tile-side stream master, tile to NI
class axis_master;
  int tile;
  int cls;
  virtual ynk_axis_if vif;
  scoreboard sb;
  int valid_gap = 0;
  axis_msg queue[$];
  int beat;
  int sent;

  // Cycle the message at the head of the queue was first offered
  bit offering;
  longint offered_at;

  function new(int tile_in, int cls_in, virtual ynk_axis_if vif_in, scoreboard sb_in);
    tile = tile_in;
    cls  = cls_in;
    vif  = vif_in;
    sb   = sb_in;
  endfunction

  function bit busy();
    return queue.size() != 0;
  endfunction

  function void clear();
    queue.delete();
    beat = 0;
    offering = 0;
    vif.tvalid = 1'b0;
  endfunction

  // Queue a snoop ack behind the message on the bus and earlier acks, ahead of the messages not
  // yet offered. A tile answers a snoop within a few cycles of its delivery, and an ack queued
  // behind a backlog of its own traffic would outlast the snoop timeout.
  function void answer(axis_msg ack);
    int index = 1;
    while (index < queue.size() && queue[index].tuser[`YNK_TUSER_ACK]) index++;
    if (queue.size() == 0) queue.push_back(ack);
    else queue.insert(index, ack);
  endfunction

  function void idle();
    vif.tvalid = 1'b0;
  endfunction

  task step(bit in_reset);
    bit done = vif.tvalid && vif.tready;
    if (in_reset && done) begin
      sb.error($sformatf("tile %0d stream %0d accepted a beat in reset", tile, cls));
      done = 0;
    end
    if (done) begin
      if (beat == 0) begin
        queue[0].send_cycle = ynk_tb_cycle;
        sb.msg_sent(queue[0]);
      end
      beat++;
      if (beat == queue[0].data.size()) begin
        void'(queue.pop_front());
        beat = 0;
        offering = 0;
        sent++;
      end
    end
    if (!vif.tvalid || done) begin
      if (queue.size() != 0 && !(valid_gap > 0 && $urandom_range(99) < valid_gap)) begin
        axis_msg msg = queue[0];
        if (!offering) begin
          offering = 1;
          offered_at = ynk_tb_cycle + 1;
        end
        vif.tvalid <= 1'b1;
        vif.tdata <= msg.data[beat];
        vif.tkeep <= msg.keep[beat];
        vif.tlast <= (beat == msg.data.size() - 1);
        vif.tid <= msg.tid;
        vif.tdest <= msg.tdest;
        vif.tuser <= msg.tuser;
      end else begin
        vif.tvalid <= 1'b0;
      end
    end
  endtask
endclass

// Tile-side stream slave, NI to tile
class axis_slave;
  int tile;
  int cls;
  virtual ynk_axis_if vif;
  scoreboard sb;
  int ready_gap = 0;
  bit stall;
  axis_msg current;
  int received;
  int beats;
  longint first_beat_cycle;

  function new(int tile_in, int cls_in, virtual ynk_axis_if vif_in, scoreboard sb_in);
    tile = tile_in;
    cls  = cls_in;
    vif  = vif_in;
    sb   = sb_in;
  endfunction

  function void clear();
    current = null;
  endfunction

  function void idle();
    vif.tready = 1'b0;
  endfunction

  task step(bit in_reset);
    bit done = vif.tvalid && vif.tready;
    if (in_reset && done) begin
      sb.error($sformatf("tile %0d stream %0d delivered a beat in reset", tile, cls));
      done = 0;
    end
    if (done) begin
      beats++;
      if (current == null) begin
        first_beat_cycle = ynk_tb_cycle;
        current = new();
        current.dst = tile;
        current.cls = cls;
        current.tid = vif.tid;
        current.tuser = vif.tuser;
        current.tdest = vif.tdest;
        current.src = int'(vif.tdest);
      end
      current.data.push_back(vif.tdata);
      current.keep.push_back(vif.tkeep);
      if (vif.tlast || current.data.size() > 3) begin
        current.recv_cycle = ynk_tb_cycle;
        received++;
        sb.msg_recv(tile, cls, current);
        current = null;
      end
    end
    vif.tready <= !stall && !(ready_gap > 0 && $urandom_range(99) < ready_gap);
  endtask
endclass

// APB4 master, one access at a time
class apb_master;
  virtual ynk_apb_if vif;
  int wait_limit = 4000;
  semaphore lock;

  function new(virtual ynk_apb_if vif_in);
    vif = vif_in;
    lock = new(1);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
  endfunction

  task access (bit write, bit [19:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr, output bit timed_out);
    int waited = 0;

    // Take the bus, which a background log reader can share with the test
    lock.get();
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.pready && waited < wait_limit);
    timed_out = !vif.pready;
    rdata = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    lock.put();
  endtask
endclass
