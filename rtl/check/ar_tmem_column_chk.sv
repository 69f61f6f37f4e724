// Search column assertions, bound into every ar_tmem_column
module ar_tmem_column_chk
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned ROWS = 10
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input owner_e [NUM_BANKS-1:0]                 carve,
    input logic   [COL_PORTS-1:0]                 port_en,
    input logic   [COL_PORTS-1:0][COL_ADDR_W-1:0] port_addr,
    input logic   [COL_PORTS-1:0][    NODE_W-1:0] port_data,
    input logic   [COL_PORTS-1:0]                 port_sbe,
    input logic   [COL_PORTS-1:0]                 port_dbe,
    input logic   [COL_PORTS-1:0][ NUM_BANKS-1:0] key_select,
    input logic   [NUM_BANKS-1:0]                 key_busy,
    input logic   [NUM_BANKS-1:0]                 bank_key_en,
    input logic   [NUM_BANKS-1:0][      ROWS-1:0] bank_key_row
);

  function automatic owner_e owner_of(int unsigned port);
    case (port)
      COL_PORT_LPM: return OWNER_LPM;
      COL_PORT_ACL: return OWNER_ACL;
      default: return OWNER_RPF;
    endcase
  endfunction

  // Bank each port addresses and whether the carve word gives it to that port, worked out
  // again from the port's address
  logic [COL_PORTS-1:0][NUM_BANKS-1:0] hits;
  logic [COL_PORTS-1:0]                owned;

  for (genvar port = 0; port < COL_PORTS; port++) begin : g_port
    logic [BANK_W-1:0] bank;

    assign bank = port_addr[port][ROWS+:BANK_W];
    assign owned[port] = carve[bank] == owner_of(port);

    for (genvar index = 0; index < NUM_BANKS; index++) begin : g_hit
      assign hits[port][index] = port_en[port] && bank == BANK_W'(index);
    end

    // A read of a bank the port does not own returns an empty node without error flags
    a_foreign_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_en[port] && !owned[port] |-> ##2 port_data[port] == '0
        && !port_sbe[port] && !port_dbe[port])
    else $error("column port %0d read a bank it does not own and got data or flags", port);
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [COL_PORTS-1:0] bank_hits;
    logic [COL_PORTS-1:0] bank_selects;
    logic [COL_PORTS-1:0] bank_owner_hits;
    logic [     ROWS-1:0] owner_row;

    always_comb begin
      owner_row = '0;
      for (int port = 0; port < COL_PORTS; port++) begin
        bank_hits[port] = hits[port][bank];
        bank_selects[port] = key_select[port][bank];
        bank_owner_hits[port] = hits[port][bank] && carve[bank] == owner_of(port);
        if (bank_owner_hits[port]) owner_row = port_addr[port][ROWS-1:0];
      end
    end

    // One key read per RAM, from the owner
    a_one_key_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_selects))
    else $error("bank %0d selected for ports %b in one cycle", bank, $sampled(bank_selects));

    a_owner_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_key_en[bank] == (bank_owner_hits != '0))
    else
      $error(
          "bank %0d owned by %0d: key read %b, ports %b address it",
          bank,
          $sampled(
              carve[bank]
          ),
          $sampled(
              bank_key_en[bank]
          ),
          $sampled(
              bank_hits
          )
      );

    a_owner_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_key_en[bank] |-> bank_key_row[bank] == owner_row)
    else
      $error(
          "bank %0d read at row %0d, its owner asked for row %0d",
          bank,
          $sampled(
              bank_key_row[bank]
          ),
          $sampled(
              owner_row
          )
      );

    // Busy for operations whenever any port addresses it
    a_bank_busy :
    assert property (@(posedge clk) disable iff (!rst_n) key_busy[bank] == (bank_hits != '0))
    else
      $error(
          "bank %0d busy %b with ports %b addressing it",
          bank,
          $sampled(
              key_busy[bank]
          ),
          $sampled(
              bank_hits
          )
      );
  end

endmodule

bind ar_tmem_column ar_tmem_column_chk #(
    .ROWS(ROWS)
) u_column_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .carve       (carve),
    .port_en     ({rpf_rd.en, acl_rd.en, lpm_rd.en}),
    .port_addr   ({rpf_rd.addr, acl_rd.addr, lpm_rd.addr}),
    .port_data   ({rpf_rd.data, acl_rd.data, lpm_rd.data}),
    .port_sbe    ({rpf_rd.sbe, acl_rd.sbe, lpm_rd.sbe}),
    .port_dbe    ({rpf_rd.dbe, acl_rd.dbe, lpm_rd.dbe}),
    .key_select  (key_select),
    .key_busy    (key_busy),
    .bank_key_en (bank_key_en),
    .bank_key_row(bank_key_row)
);
