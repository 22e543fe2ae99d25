// Cluster finder testbench at one channel, which has no neighbour.
module tb_cluster_finder_one;

  tb_cluster_finder #(.CHANNELS(1)) u_bench ();

endmodule
