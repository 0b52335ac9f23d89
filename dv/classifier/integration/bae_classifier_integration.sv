// Trigger classifier on the link of the autoencoder testbench, with its own I2C master
module bae_classifier_integration
  import bae_classifier_pkg::*;
  import bae_scenario_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input int                      cycle_i,
    input int                      cycles_i,
    input bae_pkg::bae_link_word_t link_word_i,
    input logic                    link_sof_i,
    input logic                    link_valid_i
);

  localparam logic [6:0] TARGET_ADDRESS = 7'h2B;
  localparam int PRELOAD_CYCLE = 3;
  localparam int unsigned COPIES = 3;
  localparam int unsigned ITEM_BITS = 8;

  typedef logic [ITEM_BITS-1:0] stored_item_t;

  // Copy access of the tree store, generated from the elaborated design
  `include "bae_classifier_upset_targets.svh"

  // Classifier
  bae_decision_t decision;
  logic          scl;
  logic          sda;
  logic          sda_oe;

  bae_classifier u_classifier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_word_i  (link_word_i),
      .link_sof_i   (link_sof_i),
      .link_valid_i (link_valid_i),
      .decision_o   (decision),
      .scl_i        (scl),
      .sda_i        (sda),
      .sda_oe_o     (sda_oe),
      .i2c_address_i(TARGET_ADDRESS)
  );

  // The classifier gets a bus of its own, because the autoencoder testbench's
  // master sees only the autoencoder's pull-down
  bae_i2c_master i2c_master (
      .clk_i          (clk_i),
      .target_sda_oe_i(sda_oe),
      .scl_o          (scl),
      .sda_o          (sda)
  );

  bae_classifier_upset_injector upset_injector (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cycle_i (cycle_i),
      .cycles_i(cycles_i)
  );

  // Scenario
  int    preload_bank    [$];
  int    preload_item    [$];
  int    preload_value   [$];
  int    event_cycle     [$];
  string event_text      [$];
  string requests        [$];
  event  request;
  int    trace_file = 0;
  int    reset_cycle = 0;
  logic  released = 1'b0;

  function automatic void read_scenario(input string path);
    int    file;
    string line;
    string words[$];

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "classifier scenario: cannot open %s", path);
    forever begin
      if ($fgets(line, file) == 0) break;
      split(line, words);
      if (words.size() == 0) continue;

      case (words[0])
        "build": begin
          if (words.size() != 2 || words[1] != ((TREES == 16) ? "small" : "large")) begin
            $fatal(1, "classifier scenario: %s is not this build", line);
          end
        end

        // The autoencoder scenario sets the length
        "cycles": ;

        "i2c_timing": begin
          if (words.size() != 5) $fatal(1, "classifier scenario: %s", line);
          i2c_master.scl_low = number(words[1]);
          i2c_master.scl_high = number(words[2]);
          i2c_master.data_delay = number(words[3]);
          if (number(words[4]) != 0) $fatal(1, "classifier scenario: no skew on this bus");
        end

        "preload": begin
          if (words.size() != 4) $fatal(1, "classifier scenario: %s", line);
          preload_bank.push_back(number(words[1]));
          preload_item.push_back(number(words[2]));
          preload_value.push_back(words[3].substr(2, words[3].len() - 1).atohex());
        end

        "event": begin
          string text;

          if (words.size() < 3 || !(words[2] inside {"i2c_write", "i2c_read"})) begin
            $fatal(1, "classifier scenario: unknown event in %s", line);
          end
          text = words[2];
          for (int i = 3; i < words.size(); i++) text = {text, " ", words[i]};
          event_cycle.push_back(number(words[1]));
          event_text.push_back(text);
        end

        default: $fatal(1, "classifier scenario: unknown item %s", words[0]);
      endcase
    end
    $fclose(file);
  endfunction

  // All three copies of one item
  function automatic void preload(input int unsigned bank, input int unsigned item,
                                  input stored_item_t value);
    segment_value_t segment;
    int unsigned    group = SEGMENT_GROUPS;

    for (int s = 0; s < SEGMENT_GROUPS; s++) begin
      if (segment_bank(
              s
          ) == bank && item >= segment_first_item(
              s
          ) && item < segment_first_item(
              s
          ) + ITEMS_PER_SCRUB_SEGMENT) begin
        group = s;
      end
    end
    if (group == SEGMENT_GROUPS || item >= BANK_ITEMS) begin
      $fatal(1, "classifier scenario: no item %0d in bank %0d", item, bank);
    end
    for (int c = 0; c < COPIES; c++) begin
      segment = segment_copy(group, c);
      segment[item-segment_first_item(group)] = value;
      set_segment_copy(group, c, segment);
    end
  endfunction

  initial begin
    string scenario_path;
    string trace_path;

    if (!$value$plusargs("classifier_scenario=%s", scenario_path)) begin
      $fatal(1, "no +classifier_scenario=PATH");
    end
    if (!$value$plusargs("classifier_trace=%s", trace_path)) $fatal(1, "no +classifier_trace=PATH");
    i2c_master.hold_checks = 1'b1;
    #1ns;
    read_scenario(scenario_path);
    trace_file = $fopen(trace_path, "w");
    if (trace_file == 0) $fatal(1, "cannot open %s", trace_path);
  end

  // Preloads a few cycles after each release of rst_ni, once the store has
  // left reset, and bus transfers taken half a cycle early
  always @(negedge clk_i) begin
    if (rst_ni && released && cycle_i == reset_cycle + PRELOAD_CYCLE) begin
      #1ps;
      foreach (preload_bank[i]) begin
        preload(preload_bank[i], preload_item[i], stored_item_t'(preload_value[i]));
      end
    end
    while (event_cycle.size() != 0 && event_cycle[0] <= cycle_i + 1) begin
      void'(event_cycle.pop_front());
      requests.push_back(event_text.pop_front());
      ->request;
    end
  end

  // Bus transfers, one at a time
  initial begin
    string       words[$];
    logic  [7:0] data [$];
    logic        acks [$];
    string       line;

    forever begin
      while (requests.size() == 0) @(request);
      split(requests.pop_front(), words);
      data = {};
      if (words[0] == "i2c_write") begin
        for (int i = 2; i < words.size(); i++) data.push_back(8'(words[i].atohex()));
        i2c_master.write_registers(TARGET_ADDRESS, 16'(number(words[1])), data, acks);
      end else begin
        i2c_master.read_registers(TARGET_ADDRESS, 16'(number(words[1])), number(words[2]), data,
                                  acks);
      end

      line = "";
      foreach (acks[i]) line = {line, acks[i] ? " ack" : " nack"};
      foreach (data[i]) line = {line, $sformatf(" %02h", data[i])};
      $display("cycle %0d: classifier %s %s done,%s", cycle_i, words[0], words[1], line);
    end
  end

  // One trace line per cycle in the classifier bench's format. Release
  // cycles are counted from the last cycle with rst_ni low.
  always @(posedge clk_i) begin
    if (trace_file != 0) begin
      $fwrite(trace_file, "%s%0h %h %h %h %h %h %h %h %h %h\n", (cycle_i < 0) ? "-" : "",
              (cycle_i < 0) ? -cycle_i : cycle_i, rst_ni, link_valid_i, link_sof_i, link_word_i,
              scl, sda, TARGET_ADDRESS, decision, sda_oe);
      $fflush(trace_file);
    end
    if (!rst_ni) begin
      released <= 1'b1;
      reset_cycle <= cycle_i + 1;
      i2c_master.hold_checks <= 1'b0;
    end
    if (cycle_i == cycles_i - 2) begin
      if (upset_injector.report() != 0)
        $fatal(1, "classifier integration: upset injector failures");
      if (i2c_master.errors != 0) begin
        $fatal(1, "classifier integration: %0d SDA faults of the classifier", i2c_master.errors);
      end
    end
  end

  final if (trace_file != 0) $fclose(trace_file);

endmodule

bind bae_tb bae_classifier_integration u_classifier_side (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cycle_i     (cycle),
    .cycles_i    (total_cycles),
    .link_word_i (link_word),
    .link_sof_i  (link_sof),
    .link_valid_i(link_valid)
);
