// Sample-by-sample comparison of the audio half against its bit-true model
#pragma once

namespace blw {

class Harness;

// Connects the model's samples and the probe's audio points of one harness
void audio_check_attach(Harness& harness);
// Reports the comparison and flags samples that never found a partner
void audio_check_finish(Harness& harness);

}  // namespace blw
