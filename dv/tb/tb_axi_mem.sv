// Host memory model on the engine's AXI4 master port.
`timescale 1ns / 1ps
module tb_axi_mem
  import gv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                     awvalid_i,
    output logic                     awready_o,
    input  logic [  AXI_ID_BITS-1:0] awid_i,
    input  logic [AXI_ADDR_BITS-1:0] awaddr_i,
    input  logic [ AXI_LEN_BITS-1:0] awlen_i,
    input  logic [              2:0] awsize_i,
    input  logic [              1:0] awburst_i,
    input  logic [              3:0] awcache_i,
    input  logic [              2:0] awprot_i,
    input  logic                     wvalid_i,
    output logic                     wready_o,
    input  logic [AXI_DATA_BITS-1:0] wdata_i,
    input  logic [AXI_STRB_BITS-1:0] wstrb_i,
    input  logic                     wlast_i,
    output logic                     bvalid_o,
    input  logic                     bready_i,
    output logic [  AXI_ID_BITS-1:0] bid_o,
    output logic [              1:0] bresp_o,
    input  logic                     arvalid_i,
    output logic                     arready_o,
    input  logic [  AXI_ID_BITS-1:0] arid_i,
    input  logic [AXI_ADDR_BITS-1:0] araddr_i,
    input  logic [ AXI_LEN_BITS-1:0] arlen_i,
    input  logic [              2:0] arsize_i,
    input  logic [              1:0] arburst_i,
    input  logic [              3:0] arcache_i,
    input  logic [              2:0] arprot_i,
    output logic                     rvalid_o,
    input  logic                     rready_i,
    output logic [  AXI_ID_BITS-1:0] rid_o,
    output logic [AXI_DATA_BITS-1:0] rdata_o,
    output logic [              1:0] rresp_o,
    output logic                     rlast_o
);

  localparam int B_LATENCY = 8;
  localparam int B_SPREAD = 24;  // extra write response latency drawn per burst when reordering
  localparam int MAX_ERRORS = 64;  // error ranges, unmapped memory included
  localparam int MAX_STALLS = 16;

  typedef struct {
    logic [AXI_ID_BITS-1:0]   id;
    logic [AXI_ADDR_BITS-1:0] addr;
    int unsigned              len;
    int unsigned              beat;
    longint unsigned          due;
    longint unsigned          accepted;  // cycle of the address handshake
  } burst_t;

  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    logic [1:0]             resp;
    longint unsigned        due;
  } bresp_t;

  // STORAGE AND SETTINGS
  logic [AXI_DATA_BITS-1:0] mem[longint unsigned];
  int unsigned latency = 200;
  int unsigned stall_percent = 25;
  int write_stall_percent = -1;  // WREADY and BVALID stalls, stall_percent when negative
  bit reorder = 1'b1;
  longint unsigned error_lo[MAX_ERRORS];
  longint unsigned error_hi[MAX_ERRORS];
  logic [1:0] error_resp[MAX_ERRORS];
  int error_count = 0;
  int protocol_errors = 0;

  // READ STALLS
  longint unsigned stall_addr[MAX_STALLS];
  int unsigned stall_nth[MAX_STALLS];  // which read of the address is held, from 1
  int unsigned stall_cycles[MAX_STALLS];
  int unsigned stall_reads[MAX_STALLS];
  int stall_count = 0;

  // ADDRESS HOLDS
  longint unsigned ar_hold_addr[MAX_STALLS];
  int unsigned ar_hold_cycles[MAX_STALLS];
  bit ar_hold_used[MAX_STALLS];
  int ar_hold_count = 0;
  bit ar_hold_on = 1'b0;  // the AR at ar_hold_at is not taken
  logic [AXI_ADDR_BITS-1:0] ar_hold_at = '0;
  longint unsigned ar_hold_until = 0;  // zero until the held AR is first valid
  int ar_hold_index = 0;
  logic ar_go;
  logic ar_block = 1'b0;  // ar_hold_on as seen by ARREADY, changed after the clock edge

  // TRAFFIC STATE
  burst_t reads[$];
  burst_t writes[$];
  bresp_t bresps[$];
  longint unsigned cycle = 0;
  logic [1:0] write_resp;
  int unsigned outstanding_peak = 0;
  int unsigned error_beats = 0;  // read beats answered with SLVERR or DECERR
  int unsigned window_peak = 0;  // since the last restart_peak()
  int unsigned seed = 0;
  bit seed_pending = 1'b0;
  int b_pick = 0;

  // READ DATA HOLD AND INTERLEAVE
  // The testbench sets read_hold to start no read beat until it clears it. With interleave set,
  // the pick among due bursts of different IDs comes from the memory's own generator instead of
  // $urandom, so that the beat order is the same in every simulator.
  bit read_hold = 1'b0;
  bit interleave = 1'b0;
  logic [31:0] interleave_state = 32'h1;

  function automatic int interleave_pick(input int pick);
    int due[$];
    bit [15:0] seen = '0;
    foreach (reads[i]) begin
      if (seen[reads[i].id]) continue;
      seen[reads[i].id] = 1'b1;
      if (reads[i].due <= cycle) due.push_back(i);
    end
    if (due.size() < 2) return pick;
    interleave_state ^= interleave_state << 13;
    interleave_state ^= interleave_state >> 17;
    interleave_state ^= interleave_state << 5;
    return due[interleave_state%due.size()];
  endfunction

  // HOST SIDE ACCESS
  function automatic void write_beat(input longint unsigned addr,
                                     input logic [AXI_DATA_BITS-1:0] data);
    mem[addr>>5] = data;
  endfunction

  function automatic logic [AXI_DATA_BITS-1:0] read_beat(input longint unsigned addr);
    if (mem.exists(addr >> 5)) return mem[addr>>5];
    return '0;
  endfunction

  function automatic void configure(input int unsigned lat, input int unsigned stall,
                                    input bit order, input int unsigned rng_seed);
    latency = lat;
    stall_percent = stall;
    reorder = order;
    seed = rng_seed;
    seed_pending = 1'b1;
  endfunction

  function automatic void add_error(input longint unsigned lo, input longint unsigned hi,
                                    input logic [1:0] resp);
    if (error_count >= MAX_ERRORS) begin
      $fatal(1, "memory: more than %0d error ranges", MAX_ERRORS);
    end
    error_lo[error_count]   = lo;
    error_hi[error_count]   = hi;
    error_resp[error_count] = resp;
    error_count++;
  endfunction

  // A host that repairs a region drops its error ranges before it resumes the ring.
  function automatic void remove_errors(input longint unsigned lo, input longint unsigned hi);
    for (int i = 0; i < error_count; i++) begin
      if (error_lo[i] < hi && lo < error_hi[i]) error_hi[i] = error_lo[i];
    end
  endfunction

  // The NTH read burst that starts at ADDR returns its data CYCLES later than the latency, and
  // later bursts of its ID wait behind it.
  function automatic void add_stall(input longint unsigned addr, input int unsigned nth,
                                    input int unsigned cycles);
    if (stall_count >= MAX_STALLS) begin
      $fatal(1, "memory: more than %0d read stalls", MAX_STALLS);
    end
    stall_addr[stall_count]   = addr;
    stall_nth[stall_count]    = nth;
    stall_cycles[stall_count] = cycles;
    stall_reads[stall_count]  = 0;
    stall_count++;
  endfunction

  // The next AR at ADDR is not taken for CYCLES cycles from its first valid cycle.
  function automatic void add_ar_hold(input longint unsigned addr, input int unsigned cycles);
    if (ar_hold_count >= MAX_STALLS) begin
      $fatal(1, "memory: more than %0d address holds", MAX_STALLS);
    end
    ar_hold_addr[ar_hold_count]   = addr;
    ar_hold_cycles[ar_hold_count] = cycles;
    ar_hold_used[ar_hold_count]   = 1'b0;
    ar_hold_count++;
  endfunction

  // Arms the next unused hold, so that ARREADY is already low in the first cycle of its AR.
  function automatic void arm_ar_hold();
    for (int i = 0; i < ar_hold_count; i++) begin
      if (ar_hold_used[i]) continue;
      ar_hold_used[i] = 1'b1;
      ar_hold_on      = 1'b1;
      ar_hold_at      = ar_hold_addr[i];
      ar_hold_until   = 0;
      ar_hold_index   = i;
      return;
    end
  endfunction

  function automatic longint unsigned stall_of(input logic [AXI_ADDR_BITS-1:0] addr);
    longint unsigned extra = 0;
    for (int i = 0; i < stall_count; i++) begin
      if (addr != stall_addr[i]) continue;
      stall_reads[i]++;
      if (stall_reads[i] == stall_nth[i]) begin
        extra += stall_cycles[i];
        $display("NOTE memory holds read %0d at %h for %0d more cycles, memory cycle %0d",
                 stall_reads[i], addr, stall_cycles[i], cycle);
      end
    end
    return extra;
  endfunction

  // READ DATA HOLDS
  // From the NTH read accepted at ADDR, no read data is sent for CYCLES cycles. A beat in
  // [LO, HI) of a read accepted before the release and sent after it answers RESP, unless RESP
  // is OKAY. Such beats are noted in read_hold_hit by beat address.
  longint unsigned read_hold_addr[MAX_STALLS];
  int unsigned read_hold_nth[MAX_STALLS];
  int unsigned read_hold_reads[MAX_STALLS];
  longint unsigned read_hold_cycles[MAX_STALLS];
  logic [1:0] read_hold_resp[MAX_STALLS];
  longint unsigned read_hold_lo[MAX_STALLS];
  longint unsigned read_hold_hi[MAX_STALLS];
  longint unsigned read_hold_until[MAX_STALLS];  // release cycle, zero until the hold starts
  int read_hold_count = 0;
  bit read_hold_hit[longint unsigned];

  function automatic void add_read_hold(input longint unsigned addr, input int unsigned nth,
                                        input longint unsigned cycles, input logic [1:0] resp,
                                        input longint unsigned lo, input longint unsigned hi);
    if (read_hold_count >= MAX_STALLS) begin
      $fatal(1, "memory: more than %0d read data holds", MAX_STALLS);
    end
    read_hold_addr[read_hold_count]   = addr;
    read_hold_nth[read_hold_count]    = nth;
    read_hold_reads[read_hold_count]  = 0;
    read_hold_cycles[read_hold_count] = cycles;
    read_hold_resp[read_hold_count]   = resp;
    read_hold_lo[read_hold_count]     = lo;
    read_hold_hi[read_hold_count]     = hi;
    read_hold_until[read_hold_count]  = 0;
    read_hold_count++;
  endfunction

  function automatic void start_read_hold(input logic [AXI_ADDR_BITS-1:0] addr);
    for (int i = 0; i < read_hold_count; i++) begin
      if (addr != read_hold_addr[i]) continue;
      read_hold_reads[i]++;
      if (read_hold_reads[i] != read_hold_nth[i]) continue;
      read_hold_until[i] = cycle + read_hold_cycles[i];
      $display("NOTE memory holds all read data from read %0d at %h for %0d cycles, memory cycle %0d",
               read_hold_reads[i], addr, read_hold_cycles[i], cycle);
    end
  endfunction

  function automatic bit read_held();
    for (int i = 0; i < read_hold_count; i++)
      if (read_hold_until[i] != 0 && cycle < read_hold_until[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [1:0] read_resp(input longint unsigned accepted,
                                           input longint unsigned addr);
    for (int i = 0; i < read_hold_count; i++)
      if (read_hold_until[i] != 0 && read_hold_resp[i] != RESP_OKAY &&
          accepted < read_hold_until[i] && cycle >= read_hold_until[i] &&
          addr >= read_hold_lo[i] && addr < read_hold_hi[i]) begin
        read_hold_hit[addr>>5] = 1'b1;
        return read_hold_resp[i];
      end
    return resp_at(addr);
  endfunction

  function automatic void restart_peak();
    window_peak = reads.size();
  endfunction

  function automatic logic [1:0] resp_at(input longint unsigned addr);
    for (int i = 0; i < error_count; i++) begin
      if (addr >= error_lo[i] && addr < error_hi[i]) return error_resp[i];
    end
    return RESP_OKAY;
  endfunction

  function automatic longint unsigned write_latency();
    return reorder ? B_LATENCY + $urandom % B_SPREAD : B_LATENCY;
  endfunction

  // A burst whose response is due and that is the oldest of its ID, drawn at random across IDs
  // when reordering, or -1.
  function automatic int pick_response();
    int pick = -1;
    int ready_count = 0;
    bit [15:0] seen = '0;
    foreach (bresps[i]) begin
      if (seen[bresps[i].id]) continue;
      seen[bresps[i].id] = 1'b1;
      if (bresps[i].due > cycle) continue;
      ready_count++;
      if (pick < 0 || (reorder && ($urandom % ready_count) == 0)) pick = i;
    end
    return pick;
  endfunction

  function automatic bit go();
    return ($urandom % 100) >= stall_percent;
  endfunction

  function automatic bit write_go();
    return ($urandom % 100) >= (write_stall_percent < 0 ? stall_percent : write_stall_percent);
  endfunction

  function automatic void protocol_error(input string msg);
    protocol_errors++;
    $error("memory: %s", msg);
  endfunction

  // REQUEST CHECKS
  function automatic void check_read(input logic [AXI_ID_BITS-1:0] id,
                                     input logic [AXI_ADDR_BITS-1:0] addr,
                                     input logic [AXI_LEN_BITS-1:0] len);
    if (arsize_i != 3'd5) protocol_error($sformatf("ARSIZE %0d", arsize_i));
    if (arburst_i != 2'b01) protocol_error("ARBURST is not INCR");
    if (arcache_i != 4'b0011) protocol_error($sformatf("ARCACHE %b", arcache_i));
    if (arprot_i != 3'b000) protocol_error($sformatf("ARPROT %b", arprot_i));
    if (addr[4:0] != 0) protocol_error($sformatf("unaligned read at %h", addr));
    if (len > BURST_BEATS - 1) protocol_error($sformatf("read of %0d beats", len + 1));
    if ({20'd0, addr[11:0]} + (len + 1) * BEAT_BYTES > 4096)
      protocol_error($sformatf("read at %h of %0d beats crosses 4 KB", addr, len + 1));
    if (id == ID_DESC && len != DESC_BEATS - 1)
      protocol_error($sformatf("descriptor read of %0d beats", len + 1));
    if (id != ID_DESC && id != ID_SCALAR && id != ID_POINT)
      protocol_error($sformatf("read on ID %0d", id));
  endfunction

  function automatic void check_write();
    if (awsize_i != 3'd5) protocol_error($sformatf("AWSIZE %0d", awsize_i));
    if (awburst_i != 2'b01) protocol_error("AWBURST is not INCR");
    if (awcache_i != 4'b0011) protocol_error($sformatf("AWCACHE %b", awcache_i));
    if (awprot_i != 3'b000) protocol_error($sformatf("AWPROT %b", awprot_i));
    if (awid_i != ID_RECORD) protocol_error($sformatf("write on ID %0d", awid_i));
    if (awlen_i != RECORD_BEATS - 1) protocol_error($sformatf("write of %0d beats", awlen_i + 1));
    if (awaddr_i[6:0] != 0) protocol_error($sformatf("record write at %h", awaddr_i));
  endfunction

  // CHANNELS
  assign arready_o = ar_go && !(ar_block && araddr_i == ar_hold_at);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      bresps.delete();
      ar_go     <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
    end else begin
      cycle++;
      if (seed_pending) begin
        void'($urandom(seed));
        seed_pending = 1'b0;
      end

      // READ ADDRESS
      if (!ar_hold_on) arm_ar_hold();
      if (ar_hold_on && arvalid_i && !arready_o && araddr_i == ar_hold_at) begin
        if (ar_hold_until == 0) begin
          ar_hold_until = cycle + ar_hold_cycles[ar_hold_index];
          $display("NOTE memory holds the AR at %h for %0d cycles, memory cycle %0d", ar_hold_at,
                   ar_hold_cycles[ar_hold_index], cycle);
        end
        if (cycle + 1 >= ar_hold_until) ar_hold_on = 1'b0;
      end
      if (arvalid_i && arready_o) begin
        burst_t burst;
        check_read(arid_i, araddr_i, arlen_i);
        burst.id   = arid_i;
        burst.addr = araddr_i;
        burst.len  = arlen_i;
        burst.beat = 0;
        burst.due  = cycle + latency + stall_of(araddr_i);
        burst.accepted = cycle;
        start_read_hold(araddr_i);
        reads.push_back(burst);
        if (reads.size() > outstanding_peak) outstanding_peak = reads.size();
        if (reads.size() > window_peak) window_peak = reads.size();
      end
      ar_go <= go();
      ar_block <= ar_hold_on;

      // READ DATA
      if (rvalid_o && rready_i) begin
        for (int i = 0; i < reads.size(); i++) begin
          if (reads[i].id == rid_o) begin
            reads[i].beat++;
            if (reads[i].beat > reads[i].len) reads.delete(i);
            break;
          end
        end
      end
      if (!rvalid_o || rready_i) begin
        int pick;
        int ready_count;
        bit [15:0] seen;
        pick = -1;
        ready_count = 0;
        seen = '0;
        rvalid_o <= 1'b0;
        for (int i = 0; i < reads.size(); i++) begin
          if (!seen[reads[i].id]) begin
            seen[reads[i].id] = 1'b1;
            if (reads[i].due <= cycle) begin
              ready_count++;
              if (pick < 0 || (reorder && ($urandom % ready_count) == 0)) pick = i;
            end
          end
        end
        if (interleave && !read_hold && !read_held()) pick = interleave_pick(pick);
        if (pick >= 0 && go() && !read_hold && !read_held()) begin
          longint unsigned addr;
          logic [1:0] resp;
          addr = reads[pick].addr + reads[pick].beat * BEAT_BYTES;
          resp = read_resp(reads[pick].accepted, addr);
          rvalid_o <= 1'b1;
          rid_o    <= reads[pick].id;
          rdata_o  <= read_beat(addr);
          rresp_o  <= resp;
          if (resp != RESP_OKAY) error_beats++;
          rlast_o <= (reads[pick].beat == reads[pick].len);
        end
      end
      if (rvalid_o && !rready_i) protocol_error("RREADY low with RVALID high");

      // WRITE ADDRESS
      if (awvalid_i && awready_o) begin
        burst_t burst;
        check_write();
        burst.id   = awid_i;
        burst.addr = awaddr_i;
        burst.len  = awlen_i;
        burst.beat = 0;
        burst.due  = 0;
        writes.push_back(burst);
        write_resp = RESP_OKAY;
      end
      awready_o <= go();

      // WRITE DATA
      if (wvalid_i && wready_o) begin
        if (writes.size() == 0) begin
          protocol_error("write data without an accepted address");
        end else begin
          longint unsigned addr;
          addr = writes[0].addr + writes[0].beat * BEAT_BYTES;
          if (wstrb_i != '1) protocol_error($sformatf("partial strobe %h", wstrb_i));
          if (wlast_i != (writes[0].beat == writes[0].len))
            protocol_error(
                $sformatf("WLAST %0d on beat %0d of %0d", wlast_i, writes[0].beat, writes[0].len + 1
                ));
          if (resp_at(addr) == RESP_OKAY) write_beat(addr, wdata_i);
          else write_resp = resp_at(addr);
          writes[0].beat++;
          if (writes[0].beat > writes[0].len) begin
            bresp_t rsp;
            rsp.id   = writes[0].id;
            rsp.resp = write_resp;
            rsp.due  = cycle + write_latency();
            bresps.push_back(rsp);
            writes.delete(0);
            write_resp = RESP_OKAY;
          end
        end
      end
      wready_o <= write_go() && (writes.size() > 0);

      // WRITE RESPONSE
      if (bvalid_o && bready_i) begin
        bresps.delete(b_pick);
        bvalid_o <= 1'b0;
      end else if (!bvalid_o) begin
        // Assigned apart from its declaration, since a declaration in a
        // procedural block is static and would be initialized only once.
        int pick;
        pick = pick_response();
        if (pick >= 0 && write_go()) begin
          b_pick = pick;
          bvalid_o <= 1'b1;
          bid_o    <= bresps[pick].id;
          bresp_o  <= bresps[pick].resp;
        end
      end
    end
  end

  final $display("NOTE memory answered %0d read beats with an error", error_beats);

endmodule
