// Scrub write-backs of the coefficient table against I2C commits, bound into every table.
module fv_coefficient_table_sva #(
    parameter int ADDRESS_W = fv_cluster_pkg::COEF_ADDR_W
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 access_enable,
    input logic                 access_write,
    input logic [ADDRESS_W-1:0] access_address,
    input logic                 grant_clear,
    input logic                 grant_commit,
    input logic                 grant_repair,
    input logic                 repair_fill,
    input logic [ADDRESS_W-1:0] repair_address,
    input logic                 output_loaded,   // SRAM output taken into the raw register
    input logic                 answer_loaded,
    input logic                 answer_zero
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // TAGS
  // Each register on the way from the SRAM to the write-back carries the address its word was
  // read from and whether that address has been written through the clear or I2C since.
  typedef struct packed {
    logic                 read;
    logic [ADDRESS_W-1:0] address;
    logic                 fresh;
  } tag_t;

  logic set_word;
  tag_t output_tag_r;
  tag_t raw_tag_r;
  tag_t answer_tag_r;
  tag_t repair_tag_r;

  assign set_word = access_enable && access_write && (grant_clear || grant_commit);

  function automatic tag_t age(input tag_t tag);
    tag_t result;
    result = tag;
    if (set_word && (tag.address == access_address)) begin
      result.fresh = 1'b0;
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      output_tag_r <= '0;
      raw_tag_r    <= '0;
      answer_tag_r <= '0;
      repair_tag_r <= '0;
    end else begin
      if (access_enable && !access_write) begin
        output_tag_r <= '{read: 1'b1, address: access_address, fresh: 1'b1};
      end else begin
        output_tag_r <= age(output_tag_r);
      end
      raw_tag_r <= output_loaded ? age(output_tag_r) : age(raw_tag_r);
      if (answer_loaded) begin
        answer_tag_r <= answer_zero ? '0 : age(raw_tag_r);
      end else begin
        answer_tag_r <= age(answer_tag_r);
      end
      repair_tag_r <= repair_fill ? age(answer_tag_r) : age(repair_tag_r);
    end
  end

  // WRITE-BACK PROPERTY
  p_write_back_fresh :
  assert property (grant_repair |-> (repair_tag_r.read && (repair_tag_r.address == repair_address)
                                     && repair_tag_r.fresh));

endmodule

bind fv_coefficient_table fv_coefficient_table_sva #(
    .ADDRESS_W(ADDRESS_W)
) u_coefficient_table_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .access_enable (access_enable),
    .access_write  (access_write),
    .access_address(access_address),
    .grant_clear   (grant_clear),
    .grant_commit  (grant_commit),
    .grant_repair  (grant_repair),
    .repair_fill   (repair_fill),
    .repair_address(control_r.repair_address),
    .output_loaded (control_r.flight[1].kind != 2'd0),
    .answer_loaded (control_r.flight[2].kind != 2'd0),
    .answer_zero   (control_r.flight[2].zero)
);
