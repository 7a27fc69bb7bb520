// Recovery controller encodings: event types of the event pipeline (the Recovery controller
// page, "Event pipeline").
localparam [2:0] EV_ARR = 3'd0;  // codeword arrival
localparam [2:0] EV_BF = 3'd1;  // bit-flip result
localparam [2:0] EV_MS = 3'd2;  // min-sum result
localparam [2:0] EV_DS = 3'd3;  // DMA sector written
localparam [2:0] EV_DROP = 3'd4;  // re-read removed by the scheduler
localparam [2:0] EV_ABQ = 3'd5;  // aborted context popped from a queue
localparam [2:0] EV_BC = 3'd6;  // BCH correction engine result
