// Bank stand-in for the accumulator proof

// The proof needs no bank contents, so read data is left free (anyseq).
module snf_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);
endmodule
