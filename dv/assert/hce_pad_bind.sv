// hce_pad_bind: binds the padding-unit checker into every hce_pad instance.
// Function : hce_pad_chk on the unit's ports (connected by name).
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and hce_pad_chk.

bind hce_pad hce_pad_chk u_pad_chk (.*);
