// Table store testbench at eight channels, where one group owns every table.
module tb_table_store_one_group;

  tb_table_store #(.NUM_CHANNELS(tw_pkg::GROUP_CHANNELS)) u_bench ();

endmodule
