`include "abd_ctp_defs.vh"

module tb_clu_split;

  localparam int CELLS = `ABD_RECORDS_PER_CYCLE;
  localparam int LATENCY = 3;
  localparam int WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam int ATTEN_WIDTH = `ABD_SPLIT_ATTEN_WIDTH;
  localparam int ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam int D_RANGE = 607;
  localparam int SHARED_MIN = 20000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic [CELLS*WEIGHT_WIDTH-1:0] weight_first;
  logic [CELLS*WEIGHT_WIDTH-1:0] weight_second;
  logic [ CELLS*ATTEN_WIDTH-1:0] atten_first;
  logic [ CELLS*ATTEN_WIDTH-1:0] atten_second;
  logic [CELLS*ENERGY_WIDTH-1:0] energy;
  logic [             CELLS-1:0] share;
  logic [CELLS*ENERGY_WIDTH-1:0] part_first;
  logic [CELLS*ENERGY_WIDTH-1:0] part_second;

  abd_clu_split u_dut (.*);

  // CELLS FROM THE MODEL
  int cell_weight_first[$];
  int cell_weight_second[$];
  int cell_atten_first[$];
  int cell_atten_second[$];
  int cell_energy[$];
  int cell_share[$];
  int cell_part_first[$];
  int cell_part_second[$];
  int cell_difference[$];
  real cell_exact[$];

  task automatic load(input string folder);
    int file;
    int fields[9];
    logic [63:0] exact_bits;
    file = $fopen({folder, "/cells.txt"}, "r");
    if (file == 0) $fatal(1, "cells.txt missing in %s", folder);
    while ($fscanf(
        file,
        " %d %d %d %d %d %d %d %d %d %h",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        exact_bits
    ) == 10) begin
      cell_weight_first.push_back(fields[0]);
      cell_weight_second.push_back(fields[1]);
      cell_atten_first.push_back(fields[2]);
      cell_atten_second.push_back(fields[3]);
      cell_energy.push_back(fields[4]);
      cell_share.push_back(fields[5]);
      cell_part_first.push_back(fields[6]);
      cell_part_second.push_back(fields[7]);
      cell_difference.push_back(fields[8]);
      cell_exact.push_back($bitstoreal(exact_bits));
    end
    $fclose(file);
    if (cell_energy.size() == 0 || cell_energy.size() % CELLS != 0)
      $fatal(1, "cells.txt holds %0d cells, not a whole number of cycles", cell_energy.size());
  endtask

  // DRIVE AND CHECK
  int  errors;
  int  checked;
  int  shared;
  real worst_ratio;
  int  worst_cell;
  bit  seen_difference[-D_RANGE:D_RANGE];

  task automatic drive(input int cycle);
    for (int lane = 0; lane < CELLS; lane++) begin
      int index = cycle * CELLS + lane;
      weight_first[WEIGHT_WIDTH*lane+:WEIGHT_WIDTH] = WEIGHT_WIDTH'(cell_weight_first[index]);
      weight_second[WEIGHT_WIDTH*lane+:WEIGHT_WIDTH] = WEIGHT_WIDTH'(cell_weight_second[index]);
      atten_first[ATTEN_WIDTH*lane+:ATTEN_WIDTH] = ATTEN_WIDTH'(cell_atten_first[index]);
      atten_second[ATTEN_WIDTH*lane+:ATTEN_WIDTH] = ATTEN_WIDTH'(cell_atten_second[index]);
      energy[ENERGY_WIDTH*lane+:ENERGY_WIDTH] = ENERGY_WIDTH'(cell_energy[index]);
      share[lane] = cell_share[index][0];
    end
  endtask

  task automatic check(input int cycle);
    for (int lane = 0; lane < CELLS; lane++) begin
      int index = cycle * CELLS + lane;
      int first = int'(part_first[ENERGY_WIDTH*lane+:ENERGY_WIDTH]);
      int second = int'(part_second[ENERGY_WIDTH*lane+:ENERGY_WIDTH]);
      int whole = cell_energy[index];
      checked++;
      if ($isunknown(
              part_first[ENERGY_WIDTH*lane+:ENERGY_WIDTH]
          ) || $isunknown(
              part_second[ENERGY_WIDTH*lane+:ENERGY_WIDTH]
          ) || first != cell_part_first[index] || second != cell_part_second[index]) begin
        errors++;
        if (errors <= 20)
          $display(
              "FAIL cell %0d: G %0d %0d A %0d %0d E %0d share %0d D %0d gave %0d %0d, expected %0d %0d",
              index,
              cell_weight_first[index],
              cell_weight_second[index],
              cell_atten_first[index],
              cell_atten_second[index],
              whole,
              cell_share[index],
              cell_difference[index],
              first,
              second,
              cell_part_first[index],
              cell_part_second[index]
          );
      end
      if (first + second != whole) begin
        errors++;
        if (errors <= 20)
          $display("FAIL cell %0d: parts %0d + %0d differ from E %0d", index, first, second, whole);
      end
      if (cell_share[index] != 0) seen_difference[cell_difference[index]] = 1'b1;
      if (cell_share[index] != 0 && first != 0 && second != 0) begin
        real error = real'(first) - cell_exact[index];
        real ratio = (error < 0.0 ? -error : error) / (real'(whole) / 512.0 + 1.0);
        shared++;
        if (ratio > worst_ratio) begin
          worst_ratio = ratio;
          worst_cell  = index;
        end
      end
    end
  endtask

  initial begin
    string folder;
    int cycles;
    int missing;

    if (!$value$plusargs("folder=%s", folder)) folder = "build/clu_split";
    load(folder);
    cycles = cell_energy.size() / CELLS;
    errors = 0;
    checked = 0;
    shared = 0;
    worst_ratio = 0.0;
    worst_cell = -1;

    for (int cycle = 0; cycle < cycles + LATENCY; cycle++) begin
      @(negedge clk);
      if (cycle >= LATENCY) check(cycle - LATENCY);
      if (cycle < cycles) drive(cycle);
    end

    missing = 0;
    for (int difference = -D_RANGE; difference <= D_RANGE; difference++)
    if (!seen_difference[difference]) missing++;

    if (worst_cell >= 0)
      $display(
          "WORST SPLIT MARGIN %.6f at cell %0d (D %0d, E %0d, E1 %0d, exact %.4f) over %0d shared cells",
          worst_ratio,
          worst_cell,
          cell_difference[worst_cell],
          cell_energy[worst_cell],
          cell_part_first[worst_cell],
          cell_exact[worst_cell],
          shared
      );
    $display("%0d cells checked, %0d errors", checked, errors);
    if (missing != 0) begin
      $display("FAIL %0d differences from %0d to %0d were not applied", missing, -D_RANGE, D_RANGE);
      errors++;
    end
    if (shared < SHARED_MIN) begin
      $display("FAIL only %0d shared cells, at least %0d needed", shared, SHARED_MIN);
      errors++;
    end
    if (worst_ratio > 1.0) begin
      $display("FAIL the split bound |E1 - E / (1 + 2^(-D/16))| <= E / 512 + 1 is broken");
      errors++;
    end
    if (checked != cell_energy.size()) begin
      $display("FAIL %0d of %0d cells checked", checked, cell_energy.size());
      errors++;
    end
    if (errors == 0) $display("PASS tb_clu_split");
    $finish;
  end

endmodule
