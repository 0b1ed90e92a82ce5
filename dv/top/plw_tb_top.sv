// Top-level testbench

module plw_tb_top
  import plw_pkg::*;
  import plw_tb_pkg::*;
#(
  parameter int unsigned LIST_MAX = plw_pkg::LIST_SIZE_MAX,
  parameter int unsigned LLR_READ_LATENCY = 2,
  parameter int unsigned AXI_MAX_OUTSTANDING = 4,
  parameter logic [plw_pkg::AXI_ID_BITS-1:0] AXI_ID = '0,
  parameter int unsigned OCC_QUEUE_DEPTH = 8,
  parameter int unsigned DEC_CORES = 2
);

  localparam int unsigned HALF_PERIOD = 1356;
  localparam int unsigned FILL_SETTLE = 3000;

  logic clk;
  logic rst_n;
  logic test_enable;
  bit scan_used;
  longint unsigned watchdog_limit;
  int unsigned cores_in_use;

  plw_tb_if bus_if (.clk(clk));

  apb_driver apb;
  llr_demod  demod;
  axi_slave  axi;
  power_ctrl power;
  software   sw;
  scoreboard board;

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  assign bus_if.rst_ni = rst_n;

  // Instantiate the synthesized netlist, which has no parameters, or the RTL. A netlist must
  // have been synthesized with the LIST_MAX, the queue depth and the cores of this build.
  plw_top
`ifndef PLW_GATE_LEVEL
  #(
      .LLR_READ_LATENCY(LLR_READ_LATENCY),
      .AXI_MAX_OUTSTANDING(AXI_MAX_OUTSTANDING),
      .AXI_ID(AXI_ID),
      .OCC_QUEUE_DEPTH(OCC_QUEUE_DEPTH),
      .LIST_MAX(LIST_MAX),
      .DEC_CORES(DEC_CORES)
  )
`endif
  u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .test_enable_i(test_enable),
      .apb_req_i(bus_if.apb_req),
      .apb_rsp_o(bus_if.apb_rsp),
      .llr_req_o(bus_if.llr_req),
      .llr_rsp_i(bus_if.llr_rsp),
      .axi_req_o(bus_if.axi_req),
      .axi_rsp_i(bus_if.axi_rsp),
      .pwr_req_o(bus_if.pwr_req),
      .pwr_rsp_i(bus_if.pwr_rsp),
      .irq_o(bus_if.irq)
  );

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle - progress_cycle > watchdog_limit) begin
      check(0, $sformatf("watchdog: no progress for %0d cycles", watchdog_limit));
      finish_test();
    end
  end

  function automatic void finish_test();
    $display("checks done at cycle %0d: %0d records, %0d decisions, %0d releases seen", cycle,
             board.records_seen, board.decisions_seen, board.releases_seen);
    $display("port activity: %0d LLR reads, %0d AXI bursts, %0d pushes accepted", demod.reads,
             axi.bursts, apb.pushes);
    $display("APB wait states of a checked commit: at most %0d", apb.commit_waits_max);
`ifdef PLW_GATE_LEVEL
    $display("%0d reset cycles checked quiet at the ports", reset_cycles_checked);
`else
    $display("%0d reset cycles checked quiet at the ports and the internal handshakes",
             reset_cycles_checked);
    gate_report();
    if (scan_used) begin
      check(gate_sum(gate_total).scan_idle_cycles != 0 &&
            gate_sum(gate_total).scan_busy_cycles != 0,
            "clock gate: test_enable_i was driven high but not checked in both idle and busy cycles");
    end

    $display("%0d contexts handed to core 1 checked against the epoch of their command, %0d of a one-core epoch",
             trial_core_checked, trial_core_failed);

    // A case run at one core must leave the other core without a context
    if (cores_in_use == 1) begin
      for (int unsigned core = 1; core < DEC_CORES; core++) begin
        check(core_contexts[core] == 0, $sformatf(
              "core %0d was handed %0d contexts with GLOBAL.CORES = 1", core,
              core_contexts[core]));
      end
    end
`endif
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  endfunction

  // Port trace for debugging
  int unsigned trace_cycles;
  initial begin
    if (!$value$plusargs("port_trace=%d", trace_cycles)) trace_cycles = 0;
  end

  always @(posedge clk) begin
    if (cycle < trace_cycles) begin
      $display("[%0d] rst %b psel %b pen %b pwr %b addr %03h pready %b prdata %08h err %b en %b",
               cycle, rst_n, bus_if.apb_req.psel, bus_if.apb_req.penable, bus_if.apb_req.pwrite,
               bus_if.apb_req.paddr, bus_if.apb_rsp.pready, bus_if.apb_rsp.prdata,
               bus_if.apb_rsp.pslverr, bus_if.llr_req.en);
    end
  end

  // Reset: asserted mid-cycle, released on a falling edge
  task automatic apply_reset(int unsigned cycles);
    while (sw.busy) @(posedge clk);
    apb.bus.get(1);
    @(negedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    apb.reset_state();
    demod.reset_state();
    sw.reset_state();

    // Leave right after the second rising edge, so the next access starts in the first cycle
    @(posedge clk);
    @(posedge clk);
    apb.bus.put(1);
  endtask

  // Reset during which the next APB access starts: hand the bus back after edges rising
  // edges in reset, so that its setup phase falls in the reset, and return once the reset
  // is asserted. With edges equal to cycles the setup phase lies in the first cycle of the
  // internal reset after rst_n rises, and with one more in its last cycle.
  event reset_asserted;

  task automatic apply_reset_setup(int unsigned cycles, int unsigned edges);
    while (sw.busy) @(posedge clk);
    apb.bus.get(1);
    @(negedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    ->reset_asserted;
    fork
      begin
        repeat (edges) @(posedge clk);
        apb.bus.put(1);
      end
    join_none
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    apb.reset_state();
    demod.reset_state();
    sw.reset_state();
  endtask

  // Push one command until the queue holds level entries, or refuses a push (a level above the
  // depth), and the level stays there for a while: the block may still drain into its own buffers.
  task automatic fill_queue(int group, int unsigned level, int unsigned limit, int unsigned tail,
                            logic [31:0] cmd0, logic [31:0] cmd1);
    logic [31:0] rdata;
    bit slverr;
    bit refused;
    bit reached;
    int unsigned accepted;
    int unsigned target;
    target   = level > OCC_QUEUE_DEPTH ? OCC_QUEUE_DEPTH : level;
    refused  = 0;
    reached  = 0;
    accepted = 0;
    apb.write(REG_CMD0, cmd0);
    apb.write(REG_CMD1, cmd1);
    for (int unsigned i = 0; i < limit && !reached; i++) begin
      apb.transfer(1, REG_CMD_PUSH, 32'h1, 4'hf, rdata, slverr);
      if (slverr) refused = 1;
      else accepted++;

      // Check that the level holds before stopping
      apb.read(REG_QUEUE_STATUS, rdata, slverr);
      if (rdata[3:0] >= target && (level <= OCC_QUEUE_DEPTH || refused)) begin
        repeat (FILL_SETTLE) @(posedge clk);
        apb.read(REG_QUEUE_STATUS, rdata, slverr);
        reached = rdata[3:0] >= target;
      end
    end
    $display("[%0d] queue fill: %0d pushes accepted, refused %0b", cycle, accepted, refused);
    check(reached, $sformatf("queue fill: level %0d not held after %0d pushes", target, limit));
    if (level > OCC_QUEUE_DEPTH) check(refused, "queue fill: no push was refused");
    else check(!refused, "queue fill: a push was refused");
    board.drop_group(group, accepted, tail, limit);
  endtask

  // Fail a program line whose operands do not all parse, because the step would reuse stale ones
  function automatic void operands(int parsed, int wanted, int unsigned line_number);
    assure(parsed == wanted, $sformatf("line %0d: %0d of %0d operands parsed", line_number, parsed,
                                       wanted));
  endfunction

  // Program interpreter
  task automatic run_program(string dir);
    int fd;
    string line;
    string op;
    int unsigned line_number;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] rdata;
    int unsigned arg[9];
    bit slverr;
    longint unsigned start_cycle;
    int unsigned start_okay;
    longint unsigned start_reads;
    longint unsigned poll_start;
    longint unsigned mark_cycle;
    logic [31:0] allowed[4];
    real mean;
    bit list_max_stated;
    string labels[$];
    string label;
    bit queue_depth_stated;
    bit cores_stated;
    longint unsigned measured;
    longint unsigned longest;
    longint unsigned figures[int];
    int unsigned decodes_at_step[CORES_MAX];
    int unsigned contexts_at_step[CORES_MAX];

    fd = $fopen({dir, "/program.txt"}, "r");
    if (fd == 0) begin
      check(0, {"cannot open ", dir, "/program.txt"});
      return;
    end
    start_cycle = cycle;
    start_okay  = 0;
    mark_cycle  = 0;
    line_number = 0;
    list_max_stated = 0;
    queue_depth_stated = 0;
    cores_stated = 0;
    measured = 0;
    decodes_at_step = '{default: 0};
    contexts_at_step = '{default: 0};
    while ($fgets(
        line, fd
    )) begin
      line_number++;
      if ($sscanf(line, "%s", op) != 1) continue;
      if (op.substr(0, 0) == "#") continue;
      case (op)
        "say":   $display("[%0d] %s", cycle, line.substr(4, line.len() - 2));
        "write": begin
          operands($sscanf(line, "write %h %h %h %d", addr, data, mask, arg[0]), 4, line_number);
          apb.write(addr[11:0], data, mask[3:0], arg[0][0]);
        end
        "read": begin
          operands($sscanf(line, "read %h %h %h %d", addr, data, mask, arg[0]), 4, line_number);
          apb.read(addr[11:0], rdata, slverr);
          check(slverr == arg[0][0], $sformatf(
                "line %0d: read %03h PSLVERR %0b expected %0b", line_number, addr, slverr, arg[0][0]
                ));
          if (!arg[0][0]) begin
            check((rdata & mask) === (data & mask), $sformatf(
                  "line %0d: read %03h = %08h expected %08h mask %08h",
                  line_number,
                  addr,
                  rdata,
                  data,
                  mask
                  ));
          end
        end
        "observe": begin
          operands($sscanf(
              line,
              "observe %d %h %h %h %h %h %h",
              arg[0],
              addr,
              mask,
              allowed[0],
              allowed[1],
              allowed[2],
              allowed[3]
          ), 7, line_number);
          apb.read(addr[11:0], rdata, slverr);
          check(!slverr, $sformatf("line %0d: read %03h PSLVERR", line_number, addr));
          arg[1] = 0;
          foreach (allowed[i]) begin
            if ((rdata & mask) === allowed[i]) arg[1] = 1;
          end
          check(arg[1] == 1, $sformatf(
                "line %0d: read %03h = %08h mask %08h, none of %08h %08h %08h %08h",
                line_number,
                addr,
                rdata,
                mask,
                allowed[0],
                allowed[1],
                allowed[2],
                allowed[3]
                ));
          board.observed[arg[0]] = rdata & mask;
          $display("[%0d] observation %0d: %03h = %08h", cycle, arg[0], addr, rdata & mask);
        end
        "count": begin
          operands($sscanf(
              line, "count %d %h %h %d %d %d", arg[0], addr, mask, arg[1], arg[2], arg[3]
          ), 6, line_number);
          apb.read(addr[11:0], rdata, slverr);

          // Count from an earlier observation when one is named
          data = rdata & mask;
          if (int'(arg[3]) >= 0) begin
            check(board.observed.exists(arg[3]), $sformatf(
                  "line %0d: observation %0d not made", line_number, arg[3]));
            if (board.observed.exists(arg[3])) data -= board.observed[arg[3]];
          end
          check(!slverr && data >= arg[1] && data <= arg[2], $sformatf(
                "line %0d: read %03h = %08h mask %08h, %0d counted, outside %0d to %0d",
                line_number, addr, rdata, mask, data, arg[1], arg[2]));
          board.observed[arg[0]] = data;
          $display("[%0d] observation %0d: %03h = %0d, %0d counted", cycle, arg[0], addr,
                   rdata & mask, data);
        end
        "pollcount": begin
          operands($sscanf(
              line, "pollcount %h %h %d %d %d", addr, mask, arg[0], arg[1], arg[2]
          ), 5, line_number);
          check(board.observed.exists(arg[2]), $sformatf(
                "line %0d: observation %0d not made", line_number, arg[2]));
          poll_start = cycle;
          forever begin
            apb.read(addr[11:0], rdata, slverr);
            data = (rdata & mask) - board.observed[arg[2]];
            if (data >= arg[0] || cycle - poll_start > arg[1]) break;
            repeat (4) @(posedge clk);
          end
          check(data >= arg[0], $sformatf("line %0d: poll %03h = %08h, counted %0d, waited for %0d",
                                          line_number, addr, rdata, data, arg[0]));
        end
        "poll": begin
          operands($sscanf(line, "poll %h %h %h %d", addr, data, mask, arg[0]), 4, line_number);
          poll_start = cycle;
          forever begin
            apb.read(addr[11:0], rdata, slverr);
            if ((rdata & mask) === (data & mask) || cycle - poll_start > arg[0]) break;
            repeat (4) @(posedge clk);
          end
          check((rdata & mask) === (data & mask), $sformatf(
                "line %0d: poll %03h = %08h, waited for %08h mask %08h",
                line_number,
                addr,
                rdata,
                data,
                mask
                ));
        end
        "wait": begin
          operands($sscanf(line, "wait %d", arg[0]), 1, line_number);
          repeat (arg[0]) @(posedge clk);
        end
        "load": begin
          operands($sscanf(line, "load %d %d", arg[0], arg[1]), 2, line_number);
          demod.load(arg[0], apb.pushes, arg[1]);
        end
        "reset": begin
          operands($sscanf(line, "reset %d", arg[0]), 1, line_number);
          sw.polling = 0;
          apply_reset(arg[0]);
          axi.close_segment(board.segment_records(), board.segment_is_prefix());
          board.next_segment();
          trial_segment++;
          trial_handovers = 0;
        end
        "resetsetup": begin
          operands($sscanf(line, "resetsetup %d %d", arg[0], arg[1]), 2, line_number);
          check(arg[1] <= arg[0] + 1, $sformatf(
                "line %0d: the access must start before the reset ends", line_number));
          sw.polling = 0;
          fork
            apply_reset_setup(arg[0], arg[1]);
          join_none
          @(reset_asserted);
          axi.close_segment(board.segment_records(), board.segment_is_prefix());
          board.next_segment();
          trial_segment++;
          trial_handovers = 0;
        end
        "firstaccess": begin
          check(first_cycle_access, $sformatf(
                "line %0d: no APB setup phase in the first cycle after reset", line_number));
        end
        "fill": begin
          operands($sscanf(
              line, "fill %d %d %d %d %h %h", arg[0], arg[1], arg[2], arg[3], data, mask
          ), 6, line_number);
          fill_queue(arg[0], arg[1], arg[2], arg[3], data, mask);
        end
        "ring": begin
          operands($sscanf(line, "ring %d", arg[0]), 1, line_number);
          sw.reading = arg[0][0];
        end
        "ringpause": begin
          operands($sscanf(line, "ringpause %d", arg[0]), 1, line_number);
          sw.resume_cycle = cycle + arg[0];
        end
        "poller": begin
          operands($sscanf(line, "poller %d", arg[0]), 1, line_number);
          sw.polling = arg[0][0];
          while (!sw.polling && sw.busy) @(posedge clk);
        end
        "axi": begin
          operands($sscanf(line, "axi %d %d %d %d", arg[0], arg[1], arg[2], arg[3]), 4,
                   line_number);
          axi.aw_stall = arg[0];
          axi.w_stall  = arg[1];
          axi.b_stall  = arg[2];
          axi.b_gather = arg[3];
        end
        "axierr": begin
          operands($sscanf(line, "axierr %d %d", arg[0], arg[1]), 2, line_number);
          axi.place_error(arg[0], arg[1]);
        end
        "pwr": begin
          operands($sscanf(line, "pwr %d %d", arg[0], arg[1]), 2, line_number);
          power.mode = arg[0];
          power.ready_percent = arg[1];
        end
        "sync": begin
          operands($sscanf(line, "sync %d %d %d", arg[0], arg[1], arg[2]), 3, line_number);
          while (!board.reached(arg[0], arg[1], arg[2])) @(posedge clk);
        end
        "irq": begin
          operands($sscanf(line, "irq %d", arg[0]), 1, line_number);
          @(negedge clk);
          #(SETTLE);
          check(bus_if.irq === arg[0][0], $sformatf(
                "line %0d: irq_o %b expected %0d", line_number, bus_if.irq, arg[0]));
        end
        "waitllr": begin
          operands($sscanf(line, "waitllr %d", arg[0]), 1, line_number);
          start_reads = demod.reads;
          while (demod.reads < start_reads + arg[0]) @(posedge clk);
        end
        "waitrec": begin
          operands($sscanf(line, "waitrec %d", arg[0]), 1, line_number);
          while (board.records_seen < arg[0]) @(posedge clk);
        end
        "tstart": begin
          start_cycle = cycle;
          start_okay  = axi.okay_count;
        end
        "tstop": begin
          operands($sscanf(line, "tstop %d %d", arg[0], arg[1]), 2, line_number);
          while (axi.okay_count < start_okay + arg[0]) @(posedge clk);
          measured = axi.okay_cycle[start_okay+arg[0]-1] - start_cycle;
          if (arg[1] != 0) begin
            $display("[%0d] throughput: %0d records accepted %0d cycles after the start (target %0d)",
                     cycle, arg[0], measured, arg[1]);
            check(measured <= arg[1], "throughput target");
          end else begin
            $display("[%0d] throughput: %0d records accepted %0d cycles after the start", cycle,
                     arg[0], measured);
          end
        end
        "tkeep": begin
          operands($sscanf(line, "tkeep %d", arg[0]), 1, line_number);
          figures[arg[0]] = measured;
        end
        "tratio": begin
          operands($sscanf(line, "tratio %d %d %d", arg[0], arg[1], arg[2]), 3, line_number);
          check(figures.exists(arg[0]) && figures.exists(arg[1]), $sformatf(
                "line %0d: figure %0d or %0d not measured", line_number, arg[0], arg[1]));
          if (figures.exists(arg[0]) && figures.exists(arg[1])) begin
            $display("[%0d] throughput ratio: %0d / %0d cycles = %0.1f %% (target %0d %%)", cycle,
                     figures[arg[1]], figures[arg[0]],
                     100.0 * real'(figures[arg[1]]) / real'(figures[arg[0]]), arg[2]);
            check(figures[arg[1]] * 100 <= figures[arg[0]] * arg[2], "throughput ratio target");
          end
        end
        "deccycles": begin
          operands($sscanf(line, "deccycles %d", arg[0]), 1, line_number);
`ifdef PLW_GATE_LEVEL
          check(1'b0, "deccycles step, which needs the decoder core probes of the RTL");
`else
          longest = 0;
          arg[1]  = 0;
          for (int unsigned core = 0; core < DEC_CORES; core++) begin
            $display("[%0d] core %0d: longest decode %0d cycles from hand-over to outcome", cycle,
                     core, core_longest[core]);
            if (core_longest[core] > longest) longest = core_longest[core];
            arg[1] += core_decodes[core] - decodes_at_step[core];
            decodes_at_step[core] = core_decodes[core];
            core_longest[core] = 0;
          end
          $display("[%0d] longest decode in a core: %0d cycles over %0d decodes (target %0d)",
                   cycle, longest, arg[1], arg[0]);

          // A target of 0 only restarts the count
          if (arg[0] != 0) begin
            check(arg[1] != 0 && longest <= arg[0], $sformatf(
                  "line %0d: longest decode %0d cycles over %0d decodes, target %0d",
                  line_number, longest, arg[1], arg[0]));
          end
`endif
        end
        "abortend": begin
          operands($sscanf(line, "abortend %d %d", arg[0], arg[1]), 2, line_number);
`ifdef PLW_GATE_LEVEL
          check(1'b0, "abortend step, which needs the decoder core probes of the RTL");
`else
          // The decode running in a core when the last abort took effect
          if (arg[0] < DEC_CORES) begin
            $display("[%0d] core %0d: decode running %0b when the abort took effect at cycle %0d, ended %0d cycles later (at most %0d)",
                     cycle, arg[0], abort_running[arg[0]], abort_effect_cycle,
                     abort_ran_on[arg[0]], arg[1]);
            check(abort_running[arg[0]] && abort_ran_on[arg[0]] >= 0 &&
                  abort_ran_on[arg[0]] <= arg[1], $sformatf(
                  "line %0d: core %0d %s", line_number, arg[0],
                  !abort_running[arg[0]] ? "had no decode running when the abort took effect" :
                  abort_ran_on[arg[0]] < 0 ? "still decodes the trial of the abort" :
                  $sformatf("decoded on for %0d cycles after the abort", abort_ran_on[arg[0]])));
          end else begin
            check(1'b0, $sformatf("line %0d: no core %0d on a build with DEC_CORES %0d",
                                  line_number, arg[0], DEC_CORES));
          end
`endif
        end
        "corecontexts": begin
          operands($sscanf(line, "corecontexts %d %d %d", arg[0], arg[1], arg[2]), 3,
                   line_number);
`ifdef PLW_GATE_LEVEL
          check(1'b0, "corecontexts step, which needs the decoder core probes of the RTL");
`else
          // Contexts handed to a core since its last such step
          if (arg[0] < DEC_CORES) begin
            arg[3] = core_contexts[arg[0]] - contexts_at_step[arg[0]];
            contexts_at_step[arg[0]] = core_contexts[arg[0]];
            $display("[%0d] core %0d: %0d contexts handed over since the last count (%0d to %0d expected)",
                     cycle, arg[0], arg[3], arg[1], arg[2]);
            check(arg[3] >= arg[1] && arg[3] <= arg[2], $sformatf(
                  "line %0d: core %0d was handed %0d contexts, %0d to %0d expected", line_number,
                  arg[0], arg[3], arg[1], arg[2]));
          end else begin
            check(1'b0, $sformatf("line %0d: no core %0d on a build with DEC_CORES %0d",
                                  line_number, arg[0], DEC_CORES));
          end
`endif
        end
        "frontgap": begin
`ifdef PLW_GATE_LEVEL
          check(1'b0, "frontgap step, which needs the context pool probes of the RTL");
`else
          front_last_fill = 0;
`endif
        end
        "frontcycles": begin
          operands($sscanf(line, "frontcycles %d %d", arg[0], arg[1]), 2, line_number);
`ifdef PLW_GATE_LEVEL
          check(1'b0, "frontcycles step, which needs the context pool probes of the RTL");
`else
          $display("[%0d] front: %0d contexts filled, %0d intervals with a free context, longest %0d cycles, mean %0.1f (target %0d)",
                   cycle, front_fills, front_intervals, front_longest,
                   real'(front_interval_sum) / real'(front_intervals > 0 ? front_intervals : 1),
                   arg[0]);
          // Only restart the count when no minimum is given, because a check of zeros cannot fail
          if (arg[0] != 0 || arg[1] != 0) begin
            check(front_intervals >= arg[1] && front_longest <= arg[0], $sformatf(
                  "line %0d: %0d front intervals, longest %0d cycles, %0d intervals at most %0d cycles expected",
                  line_number, front_intervals, front_longest, arg[1], arg[0]));
          end
          front_last_fill = 0;
          front_fills = 0;
          front_intervals = 0;
          front_interval_sum = 0;
          front_longest = 0;
`endif
        end
        "gate": begin
          arg = '{default: 0};
          operands($sscanf(
              line,
              "gate %d %d %d %d %d %d %d %d %d",
              arg[0],
              arg[1],
              arg[2],
              arg[3],
              arg[4],
              arg[5],
              arg[6],
              arg[7],
              arg[8]
          ), 9, line_number);
`ifdef PLW_GATE_LEVEL
          check(1'b0, "gate step, which needs the clock gate probes of the RTL");
`else
          gate_expect_activity(line_number, arg[0], arg[1], arg[2], arg[3], arg[4], arg[5], arg[6],
                               arg[7], arg[8]);
`endif
        end
        "abortwork": begin
          operands($sscanf(line, "abortwork %d", arg[0]), 1, line_number);
`ifdef PLW_GATE_LEVEL
          check(1'b0, "abortwork step, which needs the decoder probes of the RTL");
`else
          // Let the checker take the edge that completed the write first
          @(negedge clk);
          gate_expect_abort_work(line_number, arg[0][0]);
`endif
        end
        "scan": begin
          operands($sscanf(line, "scan %d", arg[0]), 1, line_number);
          @(negedge clk);
          test_enable = arg[0][0];
          if (test_enable) scan_used = 1'b1;
          $display("[%0d] test_enable_i %b", cycle, test_enable);
        end
        "statreset": begin
          board.wake_occasions = 0;
          board.wake_decodes   = 0;
        end
        "wakemean": begin
          operands($sscanf(line, "wakemean %d", arg[0]), 1, line_number);
          mean = real'(board.wake_decodes) / real'(board.wake_occasions > 0 ?
                                                   board.wake_occasions : 1);
          $display("[%0d] wake-up decodes per occasion: %0d / %0d = %0.3f (target %0.3f)", cycle,
                   board.wake_decodes, board.wake_occasions, mean, real'(arg[0]) / 1000.0);
          check(
              board.wake_occasions > 0 &&
                board.wake_decodes * 1000 <= arg[0] * board.wake_occasions,
              "mean wake-up decodes per occasion");
        end
        "sideseen": begin
          operands($sscanf(line, "sideseen %d", arg[0]), 1, line_number);
          labels.delete();
          for (int i = 2; $sscanf(board.after_fields(line, i), "%s", label) == 1; i++) begin
            labels.push_back(label);
          end
          arg[1] = board.sides_seen(labels);
          label = "";
          foreach (labels[i]) label = {label, " ", labels[i]};
          $display("[%0d] records on side%s: %0d", cycle, label, arg[1]);
          check(labels.size() > 0 && arg[1] >= arg[0], $sformatf(
                "line %0d: %0d records on the named sides, at least %0d expected", line_number,
                arg[1], arg[0]));
        end
        "mark":  mark_cycle = apb.last_done;
        "at": begin
          operands($sscanf(line, "at %d", arg[0]), 1, line_number);
          apb.next_at = mark_cycle + arg[0];

          // Only the program may use the bus, or a poll would take the placed cycle
          check(!sw.polling, $sformatf(
                "line %0d: a placed transfer needs the poller off", line_number));
          check(apb.next_at > cycle, $sformatf(
                "line %0d: cycle %0d after the mark has passed", line_number, arg[0]));
        end
        "watchdog": begin
          operands($sscanf(line, "watchdog %d", arg[0]), 1, line_number);
          watchdog_limit = arg[0];
        end
        "listmax": begin
          operands($sscanf(line, "listmax %d", arg[0]), 1, line_number);
          list_max_stated = 1;
          check(arg[0] == LIST_MAX, $sformatf(
                "line %0d: vectors for LIST_MAX %0d on a build with LIST_MAX %0d", line_number,
                arg[0], LIST_MAX));
        end
        "cores": begin
          operands($sscanf(line, "cores %d %d", arg[0], arg[1]), 2, line_number);
          cores_stated = 1;
          cores_in_use = arg[1];
          check(arg[0] == DEC_CORES && arg[1] <= DEC_CORES, $sformatf(
                "line %0d: vectors for DEC_CORES %0d at GLOBAL.CORES %0d on a build with DEC_CORES %0d",
                line_number, arg[0], arg[1], DEC_CORES));
        end
        "queuedepth": begin
          operands($sscanf(line, "queuedepth %d", arg[0]), 1, line_number);
          queue_depth_stated = 1;
          check(arg[0] == OCC_QUEUE_DEPTH, $sformatf(
                "line %0d: vectors for queue depth %0d on a build with OCC_QUEUE_DEPTH %0d",
                line_number, arg[0], OCC_QUEUE_DEPTH));
        end
        "end":   break;
        default: check(0, $sformatf("line %0d: cannot parse '%s'", line_number, op));
      endcase
      progress();
    end
    $fclose(fd);
    check(list_max_stated, "the program does not state its LIST_MAX");
    check(queue_depth_stated, "the program does not state its queue depth");
    check(cores_stated, "the program does not state its decoder cores");
  endtask

  // Main sequence
  initial begin
    string dir;

    // Start high and fall at once, so the asynchronous reset sees an edge
    rst_n = 1'b1;
    test_enable = 1'b0;
    #1;
    rst_n = 1'b0;
    cycle = 0;
    progress_cycle = 0;
    watchdog_limit = 200000;
    if (!$value$plusargs("vectors=%s", dir)) begin
      check(0, "no +vectors=<directory> given");
      finish_test();
    end
    $display("vectors: %s, LIST_MAX %0d, OCC_QUEUE_DEPTH %0d, DEC_CORES %0d", dir, LIST_MAX,
             OCC_QUEUE_DEPTH, DEC_CORES);
    gate_cores = DEC_CORES;

    board = new();
    apb   = new(bus_if);
    if (!$value$plusargs("apb_trace=%d", apb.trace)) apb.trace = 0;
    demod = new(bus_if, LLR_READ_LATENCY);
    axi = new(bus_if, apb, AXI_MAX_OUTSTANDING, AXI_ID);
    power = new(bus_if, board);
    sw = new(apb, axi, demod, board);
    if (!board.load(dir) || !demod.load_images(dir)) begin
      check(0, "expected files missing or unparsed");
      finish_test();
    end
`ifndef PLW_GATE_LEVEL
    if (!load_trial_spans(dir)) begin
      check(0, "trials.txt missing or unparsed");
      finish_test();
    end
`endif

    fork
      apb.run();
      demod.run();
      axi.run();
      power.run();
      sw.run(bus_if);
    join_none

    // Power-on reset
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);

    run_program(dir);

    // Poll to the end even where the program stopped the poller, so that a record or release
    // past the last sync still meets the scoreboard
    sw.polling = 1'b1;

    // Let late extra outputs show up before the final count
    while (board.pending() != 0) @(posedge clk);
    repeat (2000) @(posedge clk);
    check(board.pending() == 0, "expected outputs left unseen");
    axi.close_segment(board.segment_records(), board.segment_is_prefix());
    finish_test();
  end

  // Reset window as seen at the ports
  logic [1:0] release_edges;
  logic in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= '0;
    end else if (release_edges != 2'd2) begin
      release_edges <= release_edges + 2'd1;
    end
  end

  assign in_reset = !rst_n || release_edges != 2'd2;
  assign bus_if.in_reset = in_reset;

  // Skip the first edge after power-up: a synchronized reset that starts low from random
  // initial state has no falling edge, so in simulation only that edge clears its flops.
  logic first_edge_done;

  assign first_edge_done = cycle != 0;

  // Probe the decoder clock gate and the internal handshakes of the RTL only, because the
  // netlist keeps none of their names
`ifndef PLW_GATE_LEVEL
  // Decoder clock gate of each core against the rule of CLK_CTRL, and the decode time of each
  // core from the hand-over of a context to its outcome
  localparam int unsigned CORE_REQUESTS = 8;

  for (genvar core = 0; core < DEC_CORES; core++) begin : gen_core_check
    // Decoder-side requests of the core, which must never wait on a closed gate. The CRC
    // result valid is left out: it is a level that stays high until the next trial starts.
    logic [CORE_REQUESTS-1:0] requests;

    assign requests = {
      u_dut.g_core[core].u_dec_core.sort_valid,
      u_dut.g_core[core].u_dec_core.sort_out_valid,
      u_dut.g_core[core].u_dec_core.crc_start,
      u_dut.g_core[core].u_dec_core.crc_event_valid,
      u_dut.g_core[core].u_dec_core.crc_pi_rd_en,
      u_dut.ctx_llr_rd_en[core],
      u_dut.ctx_pi_rd_en[core],
      u_dut.core_ctx_release[core]
    };

    plw_tb_clock_gate #(
        .CORE(core),
        .REQUESTS(CORE_REQUESTS)
    ) u_clock_gate (
        .clk             (clk),
        .in_reset        (in_reset),
        .started         (first_edge_done),
        .test_enable     (test_enable),
        .apb_req         (bus_if.apb_req),
        .apb_rsp         (bus_if.apb_rsp),
        .gate_enable     (u_dut.g_core[core].u_clock_gate.gate_enable),
        .gated_clock     (u_dut.dec_clk[core]),
        .context_valid   (u_dut.core_ctx_valid[core]),
        .decoder_busy    (u_dut.core_busy[core]),
        .outcome_valid   (u_dut.core_outcome_valid[core]),
        .abort_valid     (u_dut.dec_abort_valid),
        .decoder_requests(requests)
    );

    longint unsigned handed_over;

    always @(posedge clk) begin
      if ($sampled(in_reset)) begin
        core_timing[core] = 1'b0;
      end else begin
        if ($sampled(u_dut.core_ctx_valid[core]) && !$past(u_dut.core_ctx_valid[core])) begin
          core_contexts[core]++;
          trial_handed[core] = 1'b1;
          core_timing[core] = 1'b1;
          handed_over = cycle;
          core_handed_over[core] = cycle;
        end

        // Time the decode that runs in the core when an abort takes effect
        if ($sampled(u_dut.dec_abort_valid)) begin
          abort_running[core] = $sampled(u_dut.core_busy[core] && !u_dut.core_outcome_valid[core]);
          abort_ran_on[core] = -1;
          abort_effect_cycle = cycle;
        end else if (abort_running[core] && abort_ran_on[core] < 0 &&
                     $sampled(!u_dut.core_busy[core] || u_dut.core_outcome_valid[core])) begin
          abort_ran_on[core] = cycle - abort_effect_cycle;
        end
        if (core_timing[core] && $sampled(u_dut.core_outcome_valid[core])) begin
          core_timing[core] = 1'b0;
          core_decodes[core]++;
          if (cycle - handed_over > core_longest[core]) core_longest[core] = cycle - handed_over;
          if (cycle - handed_over > core_longest_total[core]) begin
            core_longest_total[core] = cycle - handed_over;
          end

          // Count an outcome ahead of an older trial that is still decoding. The dispatch hands
          // over one trial per cycle, in issue order.
          for (int unsigned other = 0; other < DEC_CORES; other++) begin
            if (other != core && core_timing[other] &&
                !$sampled(u_dut.core_outcome_valid[other]) &&
                core_handed_over[other] < handed_over) begin
              core_overtakes[core]++;
            end
          end
        end
      end
    end
  end

  // Check the epoch of every context handed to a core above core 0. Hand-overs follow issue
  // order, so the count of the segment tells which commands a context can belong to. Take
  // the hand-overs of a cycle together, in case both cores start one in it.
  always @(negedge clk) begin
    int unsigned handed;
    string tags;

    handed = 0;
    for (int unsigned core = 0; core < DEC_CORES; core++) handed += trial_handed[core];
    for (int unsigned core = 1; core < DEC_CORES; core++) begin
      if (trial_handed[core]) begin
        tags = trial_one_core(trial_handovers, trial_handovers + handed - 1);
        trial_core_checked++;
        if (tags != "") begin
          trial_core_failed++;
          check(1'b0, $sformatf(
                "core %0d was handed trial %0d of segment %0d, which can only belong to commands of a one-core epoch (tag%s)",
                core, trial_handovers, trial_segment, tags));
        end
      end
    end
    trial_handovers += handed;
    for (int unsigned core = 0; core < DEC_CORES; core++) trial_handed[core] = 1'b0;
  end

  // Contexts filled by the front. An interval between two fills counts only when some context
  // was not full in each of its cycles, so that the front never waited for the cores.
  int unsigned front_fills;
  int unsigned front_intervals;
  longint unsigned front_interval_sum;
  longint unsigned front_longest;
  longint unsigned front_last_fill;
  bit front_free_throughout;

  always @(posedge clk) begin
    if ($sampled(in_reset)) begin
      front_last_fill = 0;
    end else begin
      if (($sampled(u_dut.ctx_valid) & ~$past(u_dut.ctx_valid)) != '0) begin
        front_fills++;
        if (front_last_fill != 0 && front_free_throughout) begin
          front_intervals++;
          front_interval_sum += cycle - front_last_fill;
          if (cycle - front_last_fill > front_longest) front_longest = cycle - front_last_fill;
        end
        front_last_fill = cycle;
        front_free_throughout = 1'b1;
      end
      if (&$sampled(u_dut.ctx_valid)) front_free_throughout = 1'b0;
    end
  end

  // Internal handshakes between the units of plw_top, probed by name: those of the block, then
  // those of each core
  localparam int unsigned BLOCK_HANDSHAKES = 40;
  localparam int unsigned CORE_HANDSHAKES = 13;
  localparam int unsigned INTERNAL_COUNT = BLOCK_HANDSHAKES + CORE_HANDSHAKES * DEC_CORES;
  localparam string BLOCK_NAME[BLOCK_HANDSHAKES] = '{
      "queue_valid",
      "queue_ready",
      "abort_valid",
      "ring_reset",
      "axi_error_clear",
      "cand_valid",
      "cand_ready",
      "occ_valid",
      "occ_ready",
      "fetch_trial_valid",
      "fetch_trial_ready",
      "scr_trial_valid",
      "scr_trial_ready",
      "scr_beat_valid",
      "scr_beat_ready",
      "rr_trial_valid",
      "rr_trial_ready",
      "rr_beat_valid",
      "rr_beat_ready",
      "ctx_valid[0]",
      "ctx_valid[1]",
      "ctx_valid[2]",
      "ctx_valid[3]",
      "ctx_release[0]",
      "ctx_release[1]",
      "ctx_release[2]",
      "ctx_release[3]",
      "outcome_valid",
      "outcome_ready",
      "dec_abort_valid",
      "item_valid",
      "item_ready",
      "rec_valid",
      "rec_ready",
      "llr_release_valid",
      "trial_done",
      "trial_hit",
      "wake_decision",
      "ring_full_event",
      "occ_done"
  };
  localparam string CORE_NAME[CORE_HANDSHAKES] = '{
      "core_ctx_valid",
      "core_ctx_release",
      "core_outcome_valid",
      "core_outcome_ready",
      "ctx_llr_rd_en",
      "ctx_pi_rd_en",
      "sort_valid",
      "sort_out_valid",
      "crc_start",
      "crc_pi_rd_en",
      "crc_event_valid",
      "crc_event_ready",
      "crc_result_valid"
  };
  logic [INTERNAL_COUNT-1:0] internal_active;

  assign internal_active[BLOCK_HANDSHAKES-1:0] = {
    u_dut.occ_done,
    u_dut.ring_full_event,
    u_dut.wake_decision,
    u_dut.trial_hit,
    u_dut.trial_done,
    u_dut.llr_release_valid,
    u_dut.rec_ready,
    u_dut.rec_valid,
    u_dut.item_ready,
    u_dut.item_valid,
    u_dut.dec_abort_valid,
    u_dut.outcome_ready,
    u_dut.outcome_valid,
    u_dut.ctx_release[3],
    u_dut.ctx_release[2],
    u_dut.ctx_release[1],
    u_dut.ctx_release[0],
    u_dut.ctx_valid[3],
    u_dut.ctx_valid[2],
    u_dut.ctx_valid[1],
    u_dut.ctx_valid[0],
    u_dut.rr_beat_ready,
    u_dut.rr_beat_valid,
    u_dut.rr_trial_ready,
    u_dut.rr_trial_valid,
    u_dut.scr_beat_ready,
    u_dut.scr_beat_valid,
    u_dut.scr_trial_ready,
    u_dut.scr_trial_valid,
    u_dut.fetch_trial_ready,
    u_dut.fetch_trial_valid,
    u_dut.occ_ready,
    u_dut.occ_valid,
    u_dut.cand_ready,
    u_dut.cand_valid,
    u_dut.axi_error_clear,
    u_dut.ring_reset,
    u_dut.abort_valid,
    u_dut.queue_ready,
    u_dut.queue_valid
  };

  for (genvar core = 0; core < DEC_CORES; core++) begin : gen_core_handshakes
    assign internal_active[BLOCK_HANDSHAKES+CORE_HANDSHAKES*core+:CORE_HANDSHAKES] = {
      u_dut.g_core[core].u_dec_core.crc_result_valid,
      u_dut.g_core[core].u_dec_core.crc_event_ready,
      u_dut.g_core[core].u_dec_core.crc_event_valid,
      u_dut.g_core[core].u_dec_core.crc_pi_rd_en,
      u_dut.g_core[core].u_dec_core.crc_start,
      u_dut.g_core[core].u_dec_core.sort_out_valid,
      u_dut.g_core[core].u_dec_core.sort_valid,
      u_dut.ctx_pi_rd_en[core],
      u_dut.ctx_llr_rd_en[core],
      u_dut.core_outcome_ready[core],
      u_dut.core_outcome_valid[core],
      u_dut.core_ctx_release[core],
      u_dut.core_ctx_valid[core]
    };
  end

  function automatic string active_names(logic [INTERNAL_COUNT-1:0] active);
    string names = "";
    for (int unsigned i = 0; i < INTERNAL_COUNT; i++) begin
      if (active[i] === 1'b0) continue;
      if (i < BLOCK_HANDSHAKES) begin
        names = {names, " ", BLOCK_NAME[i]};
      end else begin
        names = {
          names,
          $sformatf(
              " %s of core %0d",
              CORE_NAME[(i-BLOCK_HANDSHAKES)%CORE_HANDSHAKES],
              (i - BLOCK_HANDSHAKES) / CORE_HANDSHAKES
          )
        };
      end
    end
    return names;
  endfunction

`endif

  // Count the reset cycles checked, and note whether the first cycle after each reset
  // carried an APB setup phase
  int unsigned reset_cycles_checked;
  bit was_in_reset = 1'b1;
  bit first_cycle_access;

  always @(posedge clk) begin
    if ($sampled(first_edge_done && in_reset)) reset_cycles_checked++;
    if (was_in_reset && !$sampled(in_reset)) begin
      first_cycle_access = $sampled(bus_if.apb_req.psel && !bus_if.apb_req.penable);
    end
    was_in_reset = $sampled(in_reset);
  end

  // Assertions
  plw_reset_quiet :
  assert property (@(posedge clk) first_edge_done && in_reset |-> !bus_if.apb_rsp.pready &&
                   !bus_if.apb_rsp.pslverr && !bus_if.llr_req.en &&
                   !bus_if.axi_req.aw_valid && !bus_if.axi_req.w_valid &&
                   !bus_if.axi_req.b_ready && !bus_if.pwr_req.valid && !bus_if.irq)
  else
    check(0, $sformatf(
          "port active in reset: PREADY %b PSLVERR %b LLR %b AW %b W %b B %b power %b irq %b",
          $sampled(
              bus_if.apb_rsp.pready
          ),
          $sampled(
              bus_if.apb_rsp.pslverr
          ),
          $sampled(
              bus_if.llr_req.en
          ),
          $sampled(
              bus_if.axi_req.aw_valid
          ),
          $sampled(
              bus_if.axi_req.w_valid
          ),
          $sampled(
              bus_if.axi_req.b_ready
          ),
          $sampled(
              bus_if.pwr_req.valid
          ),
          $sampled(
              bus_if.irq
          )
          ));

`ifndef PLW_GATE_LEVEL
  plw_reset_quiet_inside :
  assert property (@(posedge clk) first_edge_done && in_reset |-> internal_active == '0)
  else
    check(0, $sformatf("an internal handshake is active in reset:%s", active_names($sampled(
          internal_active
          ))));
`endif

  plw_outputs_known :
  assert property (@(posedge clk) !in_reset |-> !$isunknown(
      {
        bus_if.apb_rsp.pready,
        bus_if.llr_req.en,
        bus_if.axi_req.aw_valid,
        bus_if.axi_req.w_valid,
        bus_if.axi_req.b_ready,
        bus_if.pwr_req.valid,
        bus_if.irq
      }
  ))
  else check(0, "a control output is unknown");

  plw_apb_response_known :
  assert property (@(posedge clk) disable iff (in_reset)
                   bus_if.apb_req.psel && bus_if.apb_req.penable && bus_if.apb_rsp.pready |->
                   !$isunknown(
      bus_if.apb_rsp.pslverr
  ) && (bus_if.apb_req.pwrite || !$isunknown(
      bus_if.apb_rsp.prdata
  )))
  else check(0, "APB response unknown");

  plw_apb_master_stable :
  assert property (@(posedge clk) disable iff (in_reset)
                   bus_if.apb_req.psel && !bus_if.apb_rsp.pready |=> $stable(
      bus_if.apb_req.paddr
  ) && $stable(
      bus_if.apb_req.pwrite
  ) && bus_if.apb_req.psel)
  else check(0, "APB request changed before PREADY");

  plw_llr_address_known :
  assert property (@(posedge clk) disable iff (in_reset) bus_if.llr_req.en |-> !$isunknown(
      bus_if.llr_req.addr
  ))
  else check(0, "LLR read address unknown");

  plw_aw_stable :
  assert property (@(posedge clk) disable iff (in_reset)
                   bus_if.axi_req.aw_valid && !bus_if.axi_rsp.aw_ready |=>
                   bus_if.axi_req.aw_valid && $stable(
      bus_if.axi_req.aw
  ))
  else check(0, "AW changed while waiting for AWREADY");

  plw_w_stable :
  assert property (@(posedge clk) disable iff (in_reset)
                   bus_if.axi_req.w_valid && !bus_if.axi_rsp.w_ready |=>
                   bus_if.axi_req.w_valid && $stable(
      bus_if.axi_req.w
  ))
  else check(0, "W changed while waiting for WREADY");

  plw_aw_attributes :
  assert property (@(posedge clk) disable iff (in_reset)
                   bus_if.axi_req.aw_valid |-> bus_if.axi_req.aw.len == 8'd7 &&
                   bus_if.axi_req.aw.size == 3'd3 && bus_if.axi_req.aw.burst == 2'd1 &&
                   bus_if.axi_req.aw.cache == '0 && bus_if.axi_req.aw.prot == '0 &&
                   bus_if.axi_req.aw.id == AXI_ID && bus_if.axi_req.aw.addr[5:0] == '0 &&
                   !$isunknown(
      bus_if.axi_req.aw
  ))
  else check(0, "AW attributes differ from one aligned 8-beat INCR burst with the build's ID");

  plw_w_strobes :
  assert property (@(posedge clk) disable iff (in_reset)
                   bus_if.axi_req.w_valid |-> &bus_if.axi_req.w.strb &&
                   !$isunknown(
      bus_if.axi_req.w
  ))
  else check(0, "W beat without every strobe");

  plw_power_stable :
  assert property (@(posedge clk) disable iff (in_reset)
                   bus_if.pwr_req.valid && !bus_if.pwr_rsp.ready |=>
                   bus_if.pwr_req.valid && $stable(
      bus_if.pwr_req
  ))
  else check(0, "power decision changed while waiting for ready");

  plw_power_known :
  assert property (@(posedge clk) disable iff (in_reset) bus_if.pwr_req.valid |-> !$isunknown(
      bus_if.pwr_req
  ))
  else check(0, "power decision unknown");

endmodule
