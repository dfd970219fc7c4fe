// ASAP7 flops for Verilator

// The UDP tables of the ASAP7 sequential models cannot be read by Verilator,
// and the platform's dff.v has only the DFFHQN flops. Yosys maps the flops of
// this design to DFFHQx4, so these models stand in for the other edge flops.

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
    output reg Q;
    input D, CLK;

    always @(posedge CLK) begin
        Q <= D;
    end
endmodule

module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
    output reg Q;
    input D, CLK;

    always @(negedge CLK) begin
        Q <= D;
    end
endmodule

module DFFLQNx1_ASAP7_75t_R (QN, D, CLK);
    output reg QN;
    input D, CLK;

    always @(negedge CLK) begin
        QN <= ~D;
    end
endmodule

module DFFLQNx2_ASAP7_75t_R (QN, D, CLK);
    output reg QN;
    input D, CLK;

    always @(negedge CLK) begin
        QN <= ~D;
    end
endmodule

module DFFLQNx3_ASAP7_75t_R (QN, D, CLK);
    output reg QN;
    input D, CLK;

    always @(negedge CLK) begin
        QN <= ~D;
    end
endmodule
