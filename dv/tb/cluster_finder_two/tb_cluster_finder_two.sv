// Cluster finder testbench at two channels, one pair of neighbours.
module tb_cluster_finder_two;

  tb_cluster_finder #(.CHANNELS(2)) u_bench ();

endmodule
