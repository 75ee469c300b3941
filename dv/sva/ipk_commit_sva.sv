// Held commit checkers

module ipk_commit_front_sva #(
    parameter integer NUM_CH = 64
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tag_valid,
    input wire [      15:0] tag_symnum,
    input wire [      15:0] post_symnum,
    input wire              bank_read,
    input wire              bank_written
);

  // The margin holds: the tag lands on the posted on-time output, never past it
  a_tag_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid |-> tag_symnum == post_symnum)
  else $error("timing front: apply tag at symbol %0d, posted for %0d", tag_symnum, post_symnum);

  // The bank flips exactly on a tagged slot
  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read != bank_written) == tag_valid);

endmodule

bind ipk_timing_front ipk_commit_front_sva #(
    .NUM_CH(NUM_CH)
) u_commit_front_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .tag_valid   (f1_valid_reg && apply_due),
    .tag_symnum  (ctx_nnext),
    .post_symnum (apply_symnum),
    .bank_read   (f1_valid_reg && ctx_bank),
    .bank_written(f1_valid_reg && bank_after)
);
