// =============================================================================
// vp_regs_props.sv : APB access, error and read-back properties
// =============================================================================

// The map below is written from the register table of the specification and
// is independent of the unit's decoder. The APB master is assumed to follow
// the APB4 protocol.
module vp_regs_props
  import vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input logic [11:0] paddr_i,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic [31:0] prdata_i,
    input logic        pready_i,
    input logic        pslverr_i,

    // Configuration out
    input cfg_t           cfg_i,
    input logic [NPH-1:0] fault_clr_i
);

  localparam int unsigned WORD_LSB = 2;

  typedef logic [9:0] word_t;

  localparam word_t VERSION_WORD = word_t'('h0FC >> WORD_LSB);

  // ===========================================================================
  // Register map
  // ===========================================================================

  // Offsets present in the map
  function automatic logic mapped(word_t word);
    return (word <= word_t'('h05C >> WORD_LSB)) ||
        ((word >= word_t'('h080 >> WORD_LSB)) && (word <= word_t'('h0B4 >> WORD_LSB))) ||
        ((word >= word_t'('h0C0 >> WORD_LSB)) && (word <= word_t'('h0C8 >> WORD_LSB))) ||
        (word == word_t'('h0E0 >> WORD_LSB)) || (word == word_t'('h0E4 >> WORD_LSB)) ||
        (word == VERSION_WORD);
  endfunction

  // Fields of the read and write registers that read back what was written
  function automatic logic [31:0] rw_fields(word_t word);
    unique case (word)
      word_t'('h004 >> WORD_LSB): return 32'h0000_0003;
      word_t'('h010 >> WORD_LSB): return 32'h00FF_FFFF;
      word_t'('h014 >> WORD_LSB): return 32'((64'd1 << PERIOD_INT_W) - 1);
      word_t'('h018 >> WORD_LSB): return 32'h0000_00FF;
      word_t'('h01C >> WORD_LSB): return 32'h000F_FFFF;
      word_t'('h020 >> WORD_LSB): return 32'h000F_FFFF;
      word_t'('h024 >> WORD_LSB): return 32'h0000_FFFF;
      word_t'('h028 >> WORD_LSB): return 32'h0000_00FF;
      word_t'('h02C >> WORD_LSB): return 32'h000F_FFFF;
      word_t'('h030 >> WORD_LSB): return 32'h3F03_FFFF;
      word_t'('h034 >> WORD_LSB): return 32'h3F03_FFFF;
      word_t'('h038 >> WORD_LSB): return 32'h3F03_FFFF;
      word_t'('h03C >> WORD_LSB): return 32'h3F03_FFFF;
      word_t'('h040 >> WORD_LSB): return 32'h7FFF_FFFF;
      word_t'('h044 >> WORD_LSB): return 32'h3F03_FFFF;
      word_t'('h048 >> WORD_LSB): return 32'h0000_FF1F;
      word_t'('h04C >> WORD_LSB): return 32'hFFFF_FFFF;
      word_t'('h050 >> WORD_LSB): return 32'h0000_FFFF;
      word_t'('h054 >> WORD_LSB): return 32'hFFFF_00FE;
      word_t'('h058 >> WORD_LSB): return 32'h00FF_FFFF;
      word_t'('h0E4 >> WORD_LSB): return 32'h0003_FFFF;
      default:                    return '0;
    endcase
  endfunction

  // Offsets whose writes reach the configuration or the fault clear
  function automatic logic config_write(word_t word);
    return (word == word_t'('h004 >> WORD_LSB)) || ((word >= word_t'('h014 >> WORD_LSB)) && (word <= word_t'('h058 >> WORD_LSB))) ||
        (word == word_t'('h09C >> WORD_LSB));
  endfunction

  // ===========================================================================
  // Protocol state
  // ===========================================================================

  logic         access;
  logic         setup;
  logic         done;
  word_t        word;
  logic         first_q;
  logic         setup_q;
  logic         wait_q;
  logic  [11:0] paddr_q;
  logic         pwrite_q;
  logic  [31:0] pwdata_q;
  logic  [ 3:0] pstrb_q;
  logic  [ 1:0] full_write_q;
  word_t        write_word_q;
  logic  [31:0] write_data_q;
  cfg_t         cfg_q;

  assign access = psel_i && penable_i;
  assign setup  = psel_i && !penable_i;
  assign done   = access && pready_i;
  assign word   = paddr_i[11:WORD_LSB];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q      <= 1'b1;
      setup_q      <= 1'b0;
      wait_q       <= 1'b0;
      paddr_q      <= '0;
      pwrite_q     <= 1'b0;
      pwdata_q     <= '0;
      pstrb_q      <= '0;
      full_write_q <= '0;
      write_word_q <= '0;
      write_data_q <= '0;
      cfg_q        <= '0;
    end else begin
      first_q      <= 1'b0;
      setup_q      <= setup;
      wait_q       <= access && !pready_i;
      paddr_q      <= paddr_i;
      pwrite_q     <= pwrite_i;
      pwdata_q     <= pwdata_i;
      pstrb_q      <= pstrb_i;
      full_write_q <= {full_write_q[0], done && pwrite_i && (pstrb_i == 4'hF)};
      cfg_q        <= cfg_i;
      if (done) begin
        write_word_q <= word;
        write_data_q <= pwdata_i;
      end
    end
  end

  // ===========================================================================
  // Derived checks
  // ===========================================================================

  logic protocol_ok;
  logic ready_right;
  logic error_right;
  logic readback;
  logic readback_right;
  logic write_ignored;
  logic version_right;
  cfg_t cfg_held;

  // APB4: enable only with select, an access after every setup and only
  // after a setup or a wait, holding the setup's address, direction and data
  assign protocol_ok = (!penable_i || psel_i) && (!(setup_q || wait_q) || access) &&
      (!access || ((setup_q || wait_q) && (paddr_i == paddr_q) && (pwrite_i == pwrite_q) &&
                   (pwdata_i == pwdata_q) && (pstrb_i == pstrb_q)));

  assign ready_right = pready_i == (rst_ni && !first_q);
  assign error_right = pslverr_i == (access && pready_i && !mapped(word));

  // A read of a read and write register in the access right after a full
  // write to it
  assign readback = done && !pwrite_i && full_write_q[1] && (write_word_q == word) && (rw_fields(
      word
  ) != '0);
  assign readback_right = prdata_i == (write_data_q & rw_fields(word));

  // VERSION reads the release constant in every read access
  assign version_right = !(done && !pwrite_i && (word == VERSION_WORD)) ||
      (prdata_i == 32'(VERSION));

  always_comb begin
    cfg_held           = cfg_q;
    cfg_held.cal_start = 1'b0;
  end

  assign write_ignored = (cfg_i == cfg_held) && (fault_clr_i == '0);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  logic other_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_write_q <= 1'b0;
    end else begin
      other_write_q <= done && pwrite_i && !config_write(word);
    end
  end

  m_apb_protocol :
  assume property (@(posedge clk_i) !rst_ni || protocol_ok);

  // No wait state once out of reset, none in reset or the cycle after
  a_ready :
  assert property (@(posedge clk_i) ready_right);

  // PSLVERR in the access phase exactly for offsets outside the map
  a_error_unmapped :
  assert property (@(posedge clk_i) !rst_ni || error_right);

  // A write outside the map or to a register without configuration fields
  // changes no configuration and clears no fault
  a_write_ignored :
  assert property (@(posedge clk_i) !rst_ni || !other_write_q || write_ignored);

  // Read data is valid in the access phase of a read
  a_readback :
  assert property (@(posedge clk_i) !rst_ni || !readback || readback_right);

  a_version :
  assert property (@(posedge clk_i) !rst_ni || version_right);

  c_error :
  cover property (@(posedge clk_i) rst_ni && pslverr_i && pwrite_i);
  c_readback :
  cover property (@(posedge clk_i) rst_ni && readback && (word == word_t'('h054 >> WORD_LSB)));
`else
  // Left out where the system testbench binds the properties
`ifndef VP_PROPS_BOUND
  m_apb_protocol :
  assert property (@(posedge clk_i) disable iff (!rst_ni) protocol_ok);
`endif

  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !pready_i);

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_right);

  a_error_unmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_right);

  a_write_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done && pwrite_i && !config_write(
      word
  ) |=> write_ignored);

  a_readback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) readback |-> readback_right);

  a_version :
  assert property (@(posedge clk_i) disable iff (!rst_ni) version_right);
`endif

endmodule
