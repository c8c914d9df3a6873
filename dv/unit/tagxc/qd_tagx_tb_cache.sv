// Tag checker testbench with the tag cache

module qd_tagx_tb_cache;

  qd_tagx_tb #(.REAL_CACHE(1'b1)) u_tb ();

endmodule
