// Die scheduler encodings: scheduling classes (the Die scheduler page, "Classes").
localparam [1:0] CLS_HRD = 2'd0;  // host read
localparam [1:0] CLS_BRD = 2'd1;  // background read
localparam [1:0] CLS_WR = 2'd2;  // write (programs)
localparam [1:0] CLS_ER = 2'd3;  // erase and maintenance
