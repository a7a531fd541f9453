`timescale 1ns / 1ps

module slv_gate_replay_tb;

  // the cocotb clock: low for 1357 ps, then high for 1356 ps
  localparam real CLOCK_LOW_NS = 1.357;
  localparam real CLOCK_HIGH_NS = 1.356;
  localparam real SAMPLE_AHEAD_NS = 0.001;
  localparam int MAX_CYCLES = 65536;
  localparam int MAX_BEATS = 4096;
  localparam int MAX_READS = 64;
  localparam int MAX_ERRORS = 20;

  localparam int TAKE_RE = 0;
  localparam int TAKE_CH = 1;
  localparam int TAKE_APB = 2;

  `include "slv_gate_dut.svh"

  // expectations of the model
  string folder;
  int ready_cycle;
  int last_cycle;

  bit take_expected[3][MAX_CYCLES];

  int beat_count;
  int beat_cycle[MAX_BEATS];
  logic [SLV_KEEP_W-1:0] beat_keep[MAX_BEATS];
  logic beat_last[MAX_BEATS];
  logic [SLV_LLR_USER_W-1:0] beat_user[MAX_BEATS];
  logic [SLV_AXIS_W-1:0] beat_data[MAX_BEATS];
  logic [SLV_AXIS_W-1:0] beat_mask[MAX_BEATS];

  int read_count;
  int read_cycle[MAX_READS];
  logic [SLV_APB_DW-1:0] read_data[MAX_READS];

  function automatic int open_file(string name);
    int handle;
    handle = $fopen({folder, "/", name}, "r");
    if (handle == 0) begin
      $fatal(1, "replay: cannot open %s/%s", folder, name);
    end
    return handle;
  endfunction

  function automatic void read_count_line(int handle, string name, int limit, output int count);
    if ($fscanf(handle, "%d", count) != 1 || count < 0 || count > limit) begin
      $fatal(1, "replay: bad count in %s", name);
    end
  endfunction

  task automatic load_expectations();
    int handle;
    int entries;
    int kind;
    int cycle;

    handle = open_file("cycles.txt");
    if ($fscanf(
            handle, "%d %d", ready_cycle, last_cycle
        ) != 2 || last_cycle < 0 || last_cycle >= MAX_CYCLES) begin
      $fatal(1, "replay: bad cycles.txt");
    end
    $fclose(handle);

    handle = open_file("takes.txt");
    read_count_line(handle, "takes.txt", 3 * MAX_CYCLES, entries);
    for (int index = 0; index < entries; index++) begin
      if ($fscanf(
              handle, "%d %d", kind, cycle
          ) != 2 || kind < 0 || kind > 2 || cycle < 0 || cycle >= MAX_CYCLES) begin
        $fatal(1, "replay: bad line %0d of takes.txt", index + 2);
      end
      take_expected[kind][cycle] = 1'b1;
    end
    $fclose(handle);

    handle = open_file("beats.txt");
    read_count_line(handle, "beats.txt", MAX_BEATS, beat_count);
    for (int index = 0; index < beat_count; index++) begin
      if ($fscanf(
              handle,
              "%d %h %h %h %h %h",
              beat_cycle[index],
              beat_keep[index],
              beat_last[index],
              beat_user[index],
              beat_data[index],
              beat_mask[index]
          ) != 6) begin
        $fatal(1, "replay: bad line %0d of beats.txt", index + 2);
      end
    end
    $fclose(handle);

    handle = open_file("reads.txt");
    read_count_line(handle, "reads.txt", MAX_READS, read_count);
    for (int index = 0; index < read_count; index++) begin
      if ($fscanf(handle, "%d %h", read_cycle[index], read_data[index]) != 2) begin
        $fatal(1, "replay: bad line %0d of reads.txt", index + 2);
      end
    end
    $fclose(handle);
  endtask

  // inputs as recorded, each sample applied at its own time
  int input_count;

  task automatic apply_inputs();
    int handle;
    longint sample_ps;
    longint now_ps;
    logic next_rst_n;
    logic next_psel;
    logic next_penable;
    logic next_pwrite;
    logic [SLV_APB_AW-1:0] next_paddr;
    logic [SLV_APB_DW-1:0] next_pwdata;
    logic [SLV_APB_DW/8-1:0] next_pstrb;
    logic [2:0] next_pprot;
    logic next_re_tvalid;
    logic [SLV_AXIS_W-1:0] next_re_tdata;
    logic next_re_tlast;
    logic [SLV_RE_USER_W-1:0] next_re_tuser;
    logic next_ch_tvalid;
    logic [SLV_AXIS_W-1:0] next_ch_tdata;
    logic next_ch_tlast;
    logic [SLV_CH_USER_W-1:0] next_ch_tuser;
    logic next_llr_tready;
    logic next_slot_strobe;
    logic next_symbol_strobe;
    logic [SLV_TIME_W-1:0] next_time_count;

    handle = open_file("inputs.txt");
    read_count_line(handle, "inputs.txt", 4 * MAX_CYCLES, input_count);
    for (int index = 0; index < input_count; index++) begin
      if ($fscanf(
              handle,
              "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              sample_ps,
              next_rst_n,
              next_psel,
              next_penable,
              next_pwrite,
              next_paddr,
              next_pwdata,
              next_pstrb,
              next_pprot,
              next_re_tvalid,
              next_re_tdata,
              next_re_tlast,
              next_re_tuser,
              next_ch_tvalid,
              next_ch_tdata,
              next_ch_tlast,
              next_ch_tuser,
              next_llr_tready,
              next_slot_strobe,
              next_symbol_strobe,
              next_time_count
          ) != 21) begin
        $fatal(1, "replay: bad line %0d of inputs.txt", index + 2);
      end
      now_ps = longint'($realtime * 1000.0);
      if (sample_ps < now_ps) begin
        $fatal(1, "replay: line %0d of inputs.txt goes back in time (%0d ps, now %0d ps)",
               index + 2, sample_ps, now_ps);
      end
      if (sample_ps > now_ps) begin
        #((sample_ps - now_ps) / 1000.0);
      end
      rst_n = next_rst_n;
      s_apb_psel = next_psel;
      s_apb_penable = next_penable;
      s_apb_pwrite = next_pwrite;
      s_apb_paddr = next_paddr;
      s_apb_pwdata = next_pwdata;
      s_apb_pstrb = next_pstrb;
      s_apb_pprot = next_pprot;
      s_re_tvalid = next_re_tvalid;
      s_re_tdata = next_re_tdata;
      s_re_tlast = next_re_tlast;
      s_re_tuser = next_re_tuser;
      s_ch_tvalid = next_ch_tvalid;
      s_ch_tdata = next_ch_tdata;
      s_ch_tlast = next_ch_tlast;
      s_ch_tuser = next_ch_tuser;
      m_llr_tready = next_llr_tready;
      slot_strobe = next_slot_strobe;
      symbol_strobe = next_symbol_strobe;
      time_count = next_time_count;
    end
    $fclose(handle);
  endtask

  int errors;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR replay: %s", text);
    end
  endfunction

  // checks on the values that each rising edge sees
  int cycle;
  int beats_seen;
  int reads_seen;
  int takes_checked;

  task automatic check_cycle();
    logic [2:0] offered;
    logic [2:0] taken;

    offered = {s_apb_psel & s_apb_penable, s_ch_tvalid, s_re_tvalid};
    taken   = {s_apb_pready, s_ch_tready, s_re_tready} & offered;
    for (int kind = TAKE_RE; kind <= TAKE_APB; kind++) begin
      if (offered[kind] === 1'b1) begin
        takes_checked++;
        if (taken[kind] !== take_expected[kind][cycle]) begin
          fail($sformatf(
               "cycle %0d: transfer %0d taken %b, the model was given %b",
               cycle,
               kind,
               taken[kind],
               take_expected[kind][cycle]
               ));
        end
      end else if (take_expected[kind][cycle]) begin
        fail($sformatf(
             "cycle %0d: transfer %0d not offered where the model was given one", cycle, kind));
      end
    end

    if (cycle >= ready_cycle && $isunknown(m_llr_tvalid)) begin
      fail($sformatf("cycle %0d: TVALID unknown", cycle));
    end

    if (m_llr_tvalid === 1'b1 && m_llr_tready === 1'b1) begin
      if (beats_seen >= beat_count) begin
        fail($sformatf("cycle %0d: beat %0d taken, %0d predicted", cycle, beats_seen, beat_count));
      end else begin
        if (beat_cycle[beats_seen] >= 0 && beat_cycle[beats_seen] != cycle) begin
          fail($sformatf(
               "beat %0d taken in cycle %0d, predicted in cycle %0d",
               beats_seen,
               cycle,
               beat_cycle[beats_seen]
               ));
        end
        if (m_llr_tkeep !== beat_keep[beats_seen]) begin
          fail($sformatf(
               "beat %0d: TKEEP %h, predicted %h", beats_seen, m_llr_tkeep, beat_keep[beats_seen]));
        end
        if (m_llr_tlast !== beat_last[beats_seen]) begin
          fail($sformatf(
               "beat %0d: TLAST %b, predicted %b", beats_seen, m_llr_tlast, beat_last[beats_seen]));
        end
        if (m_llr_tuser !== beat_user[beats_seen]) begin
          fail($sformatf(
               "beat %0d: TUSER %h, predicted %h", beats_seen, m_llr_tuser, beat_user[beats_seen]));
        end
        if ((m_llr_tdata & beat_mask[beats_seen]) !== beat_data[beats_seen]) begin
          fail($sformatf(
               "beat %0d: TDATA %h, predicted %h under mask %h",
               beats_seen,
               m_llr_tdata,
               beat_data[beats_seen],
               beat_mask[beats_seen]
               ));
        end
      end
      beats_seen++;
    end

    if (reads_seen < read_count && read_cycle[reads_seen] == cycle) begin
      if (s_apb_prdata !== read_data[reads_seen]) begin
        fail($sformatf(
             "cycle %0d: counter read %0d gave %h, model %h",
             cycle,
             reads_seen,
             s_apb_prdata,
             read_data[reads_seen]
             ));
      end
      reads_seen++;
    end
  endtask

  initial begin
    if (!$value$plusargs("replay=%s", folder)) begin
      $fatal(1, "replay: no +replay=FOLDER");
    end
    load_expectations();

    errors = 0;
    beats_seen = 0;
    reads_seen = 0;
    takes_checked = 0;
    clk = 1'b0;

    fork
      apply_inputs();
      begin
        for (cycle = 0; cycle <= last_cycle; cycle++) begin
          #(CLOCK_LOW_NS - SAMPLE_AHEAD_NS);
          check_cycle();
          #(SAMPLE_AHEAD_NS);
          clk = 1'b1;
          #(CLOCK_HIGH_NS);
          clk = 1'b0;
        end
      end
    join

    if (beats_seen != beat_count) begin
      fail($sformatf("%0d beats taken, %0d predicted", beats_seen, beat_count));
    end
    if (reads_seen != read_count) begin
      fail($sformatf("%0d counter reads checked, %0d recorded", reads_seen, read_count));
    end
    $display(
        "replay: %0d cycles, %0d input samples, %0d transfers checked, %0d of %0d beats, %0d of %0d counter reads, %0d errors",
        cycle, input_count, takes_checked, beats_seen, beat_count, reads_seen, read_count, errors);
    if (errors != 0) begin
      $error("replay: %0d errors", errors);
    end
    $finish;
  end

endmodule
