// Code-slot storage

module nbl_host_table #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       wr_valid,
    input  logic            [nbl_pkg::SLOT_W-1:0]                      wr_slot,
    input  logic            [nbl_pkg::CIRC_W-1:0]                      wr_index,
    input  nbl_pkg::entry_t                                            wr_entry,
    input  logic            [      CFG.PIPES-1:0]                      code_req_valid,
    input  logic            [      CFG.PIPES-1:0][nbl_pkg::SLOT_W-1:0] code_req_slot,
    input  logic            [      CFG.PIPES-1:0][nbl_pkg::CIRC_W-1:0] code_req_index,
    output logic            [      CFG.PIPES-1:0]                      code_rsp_valid,
    output nbl_pkg::entry_t [      CFG.PIPES-1:0]                      code_rsp_entry,
    input  logic                                                       enc_req_valid,
    input  logic            [nbl_pkg::SLOT_W-1:0]                      enc_req_slot,
    input  logic            [nbl_pkg::CIRC_W-1:0]                      enc_req_index,
    output logic                                                       enc_rsp_valid,
    output nbl_pkg::entry_t                                            enc_rsp_entry
);

  import nbl_pkg::SLOT_W;
  import nbl_pkg::CIRC_W;
  import nbl_pkg::ROW_W;
  import nbl_pkg::COL_W;
  import nbl_pkg::Z_W;
  import nbl_pkg::EXP_W;
  import nbl_pkg::entry_t;

  localparam int unsigned SLOTS = CFG.SLOTS;
  localparam int unsigned ENTRIES = CFG.SLOT_ENTRIES;
  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned PIPES = CFG.PIPES;
  localparam int unsigned PORTS = PIPES + 1;
  localparam int unsigned PORT_ENC = PIPES;

  // Entry as stored, with an exponent of the build's field
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] column;
    logic [P-1:0]     exponent;
    logic [Z_W-1:0]   shift;
  } stored_t;

  // Build only inside the envelope of the interface
  if (SLOTS < 1 || SLOTS > nbl_pkg::SLOTS || ENTRIES < 1 || ENTRIES > nbl_pkg::CIRC_MAX) begin : gen_envelope
    $error("nbl_host_table: %0d slots of %0d entries lie outside the interface", SLOTS, ENTRIES);
  end

  stored_t [SLOTS-1:0][ENTRIES-1:0] store;

  // Read ports
  logic    [PORTS-1:0]              req_valid;
  logic    [PORTS-1:0][ SLOT_W-1:0] req_slot;
  logic    [PORTS-1:0][ CIRC_W-1:0] req_index;
  logic    [PORTS-1:0]              addr_valid;
  logic    [PORTS-1:0][ SLOT_W-1:0] addr_slot;
  logic    [PORTS-1:0][ CIRC_W-1:0] addr_index;
  logic    [PORTS-1:0]              data_valid;
  stored_t [PORTS-1:0]              data;

  // Write one entry a cycle
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned index = 0; index < ENTRIES; index++) begin
        if (wr_valid && wr_slot == SLOT_W'(slot) && wr_index == CIRC_W'(index)) begin
          store[slot][index] <= '{
              row: wr_entry.row,
              column: wr_entry.column,
              exponent: wr_entry.exponent[P-1:0],
              shift: wr_entry.shift
          };
        end
      end
    end
  end

  assign req_valid[PIPES-1:0] = code_req_valid;
  assign req_slot[PIPES-1:0]  = code_req_slot;
  assign req_index[PIPES-1:0] = code_req_index;
  assign req_valid[PORT_ENC]  = enc_req_valid;
  assign req_slot[PORT_ENC]   = enc_req_slot;
  assign req_index[PORT_ENC]  = enc_req_index;

  // Register the address of each port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid <= '0;
      addr_slot  <= '0;
      addr_index <= '0;
      data_valid <= '0;
    end else begin
      addr_valid <= req_valid;
      data_valid <= addr_valid;
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (req_valid[port]) begin
          addr_slot[port]  <= req_slot[port];
          addr_index[port] <= req_index[port];
        end
      end
    end
  end

  // Select the entry and register it
  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (addr_valid[port]) data[port] <= store[addr_slot[port]][addr_index[port]];
    end
  end

  assign code_rsp_valid = data_valid[PIPES-1:0];
  assign enc_rsp_valid  = data_valid[PORT_ENC];
  for (genvar core = 0; core < PIPES; core++) begin : gen_code_port
    assign code_rsp_entry[core] = '{
            row: data[core].row,
            column: data[core].column,
            exponent: EXP_W'(data[core].exponent),
            shift: data[core].shift
        };
  end
  assign enc_rsp_entry = '{
          row: data[PORT_ENC].row,
          column: data[PORT_ENC].column,
          exponent: EXP_W'(data[PORT_ENC].exponent),
          shift: data[PORT_ENC].shift
      };

`ifndef SYNTHESIS
  // Stay inside the built slots and entries
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> 32'(wr_slot) < SLOTS && 32'(wr_index) < ENTRIES)
  else $error("nbl_host_table: write to slot %0d entry %0d outside the build", wr_slot, wr_index);
  for (genvar core = 0; core < PIPES; core++) begin : gen_code_check
    assert property (@(posedge clk) disable iff (!rst_n)
        code_req_valid[core] |-> 32'(code_req_slot[core]) < SLOTS && 32'(code_req_index[core]) < ENTRIES)
    else
      $error(
          "nbl_host_table: code read of core %0d, slot %0d entry %0d outside the build",
          core,
          code_req_slot[core],
          code_req_index[core]
      );
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_req_valid |-> 32'(enc_req_slot) < SLOTS && 32'(enc_req_index) < ENTRIES)
  else
    $error(
        "nbl_host_table: encoder read of slot %0d entry %0d outside the build",
        enc_req_slot,
        enc_req_index
    );

  // Answer every request two cycles later
  for (genvar port = 0; port < PORTS; port++) begin : gen_port_check
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[port] |-> ##2 data_valid[port])
    else $error("nbl_host_table: read of port %0d not answered", port);
    assert property (@(posedge clk) disable iff (!rst_n) data_valid[port] |-> $past(
        req_valid[port], 2
    ))
    else $error("nbl_host_table: response on port %0d without a request", port);

    // Read no entry in the cycle in which it is written
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid && addr_valid[port] |-> !(addr_slot[port] == wr_slot && addr_index[port] == wr_index))
    else $error("nbl_host_table: read of port %0d hits the entry being written", port);
  end
`endif

endmodule
