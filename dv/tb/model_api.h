#pragma once

#ifdef BZA_HAVE_MODEL
#include "bza_model.h"
namespace tb {
constexpr bool kModelBuilt = true;
}
#else
#include "model_stub.h"
namespace tb {
constexpr bool kModelBuilt = false;
}
#endif
