// hce_sampler_bind: binds the rejection-sampler checker into every hce_sampler instance.
// Function : hce_sampler_chk on the unit's ports and stage signals (connected by name).
// Latency  : none (assertions only).
// Handshake: none. Compile with the design and hce_sampler_chk.

bind hce_sampler hce_sampler_chk u_sampler_chk (.*);
